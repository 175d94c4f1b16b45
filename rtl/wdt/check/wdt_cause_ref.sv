// wdt_cause_ref: the watchdog's trip causes restated from the specification,
// as a function of the watchdog state and inputs before an edge. Used by the
// checker and by the formal proof as the reference for the cause register.
module wdt_cause_ref
  import wdt_pkg::*;
(
    input  logic                                enabled_q,
    input  logic                                tripped_q,
    input  wdt_phase_e                          phase_q,
    input  logic            [   CountWidth-1:0] count_q,
    input  logic            [PrescaleWidth-1:0] prescale_q,
    input  logic                                freeze,
    input  logic            [PrescaleWidth-1:0] prescale,     // of the active configuration
    input  logic            [   CountWidth-1:0] open_ticks,
    input  logic                                event_valid,
    input  wdt_event_kind_e                     event_kind,
    input  logic                                bad_key,
    input  logic                                halted,
    output logic            [   CauseWidth-1:0] events
);

  logic                running;
  logic                service;
  logic                tick;
  logic [CountWidth:0] open_length;

  assign running = enabled_q && !tripped_q;
  assign service = running && event_valid && (event_kind == EventService);
  assign tick = running && !(freeze && halted) && (prescale_q == prescale);
  assign open_length = (open_ticks == '0) ? (CountWidth + 1)'(1) : {1'b0, open_ticks};

  always_comb begin
    events = '0;
    events[CauseEarlyBit] = service && (phase_q == PhaseClosed);
    events[CauseLateBit] = tick && (phase_q == PhaseOpen)
        && (({1'b0, count_q} + 1'b1) == open_length) && !(service && (phase_q == PhaseOpen));
    events[CauseBadKeyBit] = running && bad_key;
  end

endmodule

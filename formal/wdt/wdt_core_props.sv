// wdt_core_props: the trip-cause properties of wdt_core as clocked immediate
// assertions for SymbiYosys, bound into wdt_core. The events are restated
// here from the specification's trip causes: no trip without a cause, a trip
// at every event, the cause is the set of events of the trip edge, and it
// never changes while tripped.
module wdt_core_props
  import wdt_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            enabled_q,
    input logic                            tripped_q,
    input logic        [   CauseWidth-1:0] cause_q,
    input wdt_phase_e                      phase_q,
    input logic        [   CountWidth-1:0] count_q,
    input logic        [PrescaleWidth-1:0] prescale_q,
    input wdt_config_t                     active_q,
    input logic                            event_valid,
    input wdt_event_t                      event_word,
    input logic                            bad_key,
    input logic                            halted
);

  logic                  past_valid = 1'b0;
  logic                  past_rst;
  logic                  past_tripped;
  logic [CauseWidth-1:0] past_cause;
  logic [CauseWidth-1:0] past_events;

  logic                  running;
  logic                  service;
  logic                  tick;
  logic [  CountWidth:0] open_length;
  logic [CauseWidth-1:0] events;

  assign running = enabled_q && !tripped_q;
  assign service = running && event_valid && (event_word.kind == EventService);
  assign tick = running && !(active_q.freeze && halted) && (prescale_q == active_q.prescale);
  assign open_length = (active_q.open_ticks == '0) ? (CountWidth + 1)'(1)
      : {1'b0, active_q.open_ticks};

  always_comb begin
    events = '0;
    events[CauseEarlyBit] = service && (phase_q == PhaseClosed);
    events[CauseLateBit] = tick && (phase_q == PhaseOpen) && (({1'b0, count_q} + 1'b1) == open_length)
        && !(service && (phase_q == PhaseOpen));
    events[CauseBadKeyBit] = running && bad_key;
  end

  always_ff @(posedge clk) begin
    past_valid   <= 1'b1;
    past_rst     <= rst;
    past_tripped <= tripped_q;
    past_cause   <= cause_q;
    past_events  <= events;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_no_trip_without_cause : assert (tripped_q == (cause_q != '0));
      a_trip_on_event : assert (past_tripped || (tripped_q == (past_events != '0)));
      a_cause_matches_event : assert (past_tripped || !tripped_q || (cause_q == past_events));
      a_cause_stable : assert (!past_tripped || (tripped_q && (cause_q == past_cause)));
    end
  end

endmodule

// wdt_core: the watchdog domain (wdt_clk). Enable, prescaler, closed and open
// windows, trip with its cause, early warning, the reset-request pulse and
// the clock monitor's toggle. Every decision uses the state before the edge;
// a trip freezes the state.
module wdt_core
  import wdt_pkg::*;
(
    input logic            clk,  // wdt_clk
    input logic            rst,
          wdt_core_if.core link
);

  logic                              enabled_q;
  logic                              tripped_q;
  logic        [     CauseWidth-1:0] cause_q;
  wdt_phase_e                        phase_q;
  logic        [     CountWidth-1:0] count_q;
  logic        [  PrescaleWidth-1:0] prescale_q;
  wdt_config_t                       active_q;
  logic                              warn_q;
  logic                              reset_req_q;
  logic        [PulseCountWidth-1:0] pulse_count_q;
  logic                              clock_toggle_q;

  logic                              enabled_d;
  logic                              tripped_d;
  logic        [     CauseWidth-1:0] cause_d;
  wdt_phase_e                        phase_d;
  logic        [     CountWidth-1:0] count_d;
  logic        [  PrescaleWidth-1:0] prescale_d;
  wdt_config_t                       active_d;
  logic                              warn_d;
  logic                              reset_req_d;
  logic        [PulseCountWidth-1:0] pulse_count_d;

  logic                              running;
  logic                              frozen;
  logic                              tick;
  logic        [     CountWidth-1:0] open_length;
  logic                              start_request;
  logic                              start_event;
  wdt_config_t                       start_config;
  logic                              service;
  logic                              early;
  logic                              valid_service;
  logic                              late;
  logic                              bad_key;
  logic        [     CauseWidth-1:0] trip_events;
  logic                              trip_now;

  // An open window of 0 ticks is taken as 1 tick.
  function automatic logic [CountWidth-1:0] open_ticks_of(logic [CountWidth-1:0] open_ticks);
    return (open_ticks == '0) ? CountWidth'(1) : open_ticks;
  endfunction

  // The warning is a function of the state, so the registered output always
  // matches the window state it reports.
  function automatic logic warn_of(logic [CountWidth-1:0] open_ticks,
                                   logic [CountWidth-1:0] warn_ticks, wdt_phase_e phase,
                                   logic [CountWidth-1:0] count);
    logic [CountWidth:0] ticks_left;
    ticks_left = {1'b0, open_ticks_of(open_ticks)} - {1'b0, count};
    return (warn_ticks != '0) && (phase == PhaseOpen) && (ticks_left <= {1'b0, warn_ticks});
  endfunction

  assign running = enabled_q && !tripped_q;
  assign frozen = active_q.freeze && link.halted;
  assign tick = running && !frozen && (prescale_q == active_q.prescale);
  assign open_length = open_ticks_of(active_q.open_ticks);

  assign start_request = link.event_valid && (link.event_word.kind == EventStart);
  assign start_event = !enabled_q && (link.strap || start_request);
  // A strap enable keeps the active configuration, the defaults after reset.
  assign start_config = start_request ? link.event_word.settings : active_q;

  assign service = running && link.event_valid && (link.event_word.kind == EventService);
  assign early = service && (phase_q == PhaseClosed);
  assign valid_service = service && (phase_q == PhaseOpen);
  assign late = tick && (phase_q == PhaseOpen) && ((count_q + 1'b1) == open_length)
      && !valid_service;
  assign bad_key = running && link.bad_key;

  always_comb begin
    trip_events = '0;
    trip_events[CauseEarlyBit] = early;
    trip_events[CauseLateBit] = late;
    trip_events[CauseBadKeyBit] = bad_key;
  end
  assign trip_now = (trip_events != '0);

  always_comb begin
    enabled_d     = enabled_q || start_event;
    tripped_d     = tripped_q;
    cause_d       = cause_q;
    phase_d       = phase_q;
    count_d       = count_q;
    prescale_d    = prescale_q;
    active_d      = active_q;
    reset_req_d   = reset_req_q;
    pulse_count_d = pulse_count_q;

    if (trip_now) begin
      tripped_d = 1'b1;
      cause_d   = trip_events;
    end else if (start_event || valid_service) begin
      active_d   = start_event ? start_config : link.event_word.settings;
      prescale_d = '0;
      count_d    = '0;
      phase_d    = (active_d.closed_ticks == '0) ? PhaseOpen : PhaseClosed;
    end else if (tick) begin
      prescale_d = '0;
      if ((phase_q == PhaseClosed) && ((count_q + 1'b1) == active_q.closed_ticks)) begin
        phase_d = PhaseOpen;
        count_d = '0;
      end else begin
        count_d = count_q + 1'b1;
      end
    end else if (running && !frozen) begin
      prescale_d = prescale_q + 1'b1;
    end

    if (trip_now) begin
      reset_req_d   = 1'b1;
      pulse_count_d = PulseCountWidth'(1);
    end else if (reset_req_q) begin
      if (pulse_count_q == PulseCountWidth'(ResetPulseCycles)) begin
        reset_req_d = 1'b0;
      end else begin
        pulse_count_d = pulse_count_q + 1'b1;
      end
    end

    warn_d = warn_of(active_d.open_ticks, active_d.warn_ticks, phase_d, count_d);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      enabled_q      <= 1'b0;
      tripped_q      <= 1'b0;
      cause_q        <= '0;
      phase_q        <= PhaseClosed;
      count_q        <= '0;
      prescale_q     <= '0;
      active_q       <= DefaultConfig;
      warn_q         <= 1'b0;
      reset_req_q    <= 1'b0;
      pulse_count_q  <= '0;
      clock_toggle_q <= 1'b0;
    end else begin
      enabled_q      <= enabled_d;
      tripped_q      <= tripped_d;
      cause_q        <= cause_d;
      phase_q        <= phase_d;
      count_q        <= count_d;
      prescale_q     <= prescale_d;
      active_q       <= active_d;
      warn_q         <= warn_d;
      reset_req_q    <= reset_req_d;
      pulse_count_q  <= pulse_count_d;
      // Free running, trip or not: the clk domain counts its changes.
      clock_toggle_q <= !clock_toggle_q;
    end
  end

  assign link.snapshot = '{
          enabled: enabled_q,
          tripped: tripped_q,
          cause: cause_q,
          warn: warn_q,
          open_window: (phase_q == PhaseOpen),
          frozen: frozen,
          count: count_q
      };
  assign link.trip = tripped_q;
  assign link.reset_req = reset_req_q;
  assign link.warn = warn_q;
  assign link.clock_toggle = clock_toggle_q;

endmodule

// wdt_core_checker: the watchdog domain. No trip without a cause, the cause
// is the set of events of the trip edge and never changes, the reset request
// is ResetPulseCycles long once per trip, the warning matches its
// definition, and the window state stays in range.
// Nothing is checked before the first edge in reset.
module wdt_core_checker
  import wdt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic enabled_q,
    input logic tripped_q,
    input logic [CauseWidth-1:0] cause_q,
    input wdt_phase_e phase_q,
    input logic [CountWidth-1:0] count_q,
    input logic [PrescaleWidth-1:0] prescale_q,
    input wdt_config_t active_q,
    input logic warn_q,
    input logic reset_req_q,
    input logic frozen,
    input logic event_valid,
    input wdt_event_kind_e event_kind,
    input logic bad_key_sync,
    input logic halted,
    input logic window_start,  // enable or valid service at this edge
    input logic [CauseWidth-1:0] trip_events
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  logic [CountWidth-1:0] open_length;
  logic [  CountWidth:0] ticks_left;
  logic                  warn_expected;
  logic [           7:0] pulse_clocks;  // clocks of the current reset request
  logic [CauseWidth-1:0] expected_events;  // the trip causes, restated from the specification

  assign open_length = (active_q.open_ticks == '0) ? CountWidth'(1) : active_q.open_ticks;
  assign ticks_left = {1'b0, open_length} - {1'b0, count_q};
  assign warn_expected = (active_q.warn_ticks != '0) && (phase_q == PhaseOpen)
      && (ticks_left <= {1'b0, active_q.warn_ticks});

  wdt_cause_ref u_cause_ref (
      .enabled_q  (enabled_q),
      .tripped_q  (tripped_q),
      .phase_q    (phase_q),
      .count_q    (count_q),
      .prescale_q (prescale_q),
      .freeze     (active_q.freeze),
      .prescale   (active_q.prescale),
      .open_ticks (active_q.open_ticks),
      .event_valid(event_valid),
      .event_kind (event_kind),
      .bad_key    (bad_key_sync),
      .halted     (halted),
      .events     (expected_events)
  );

  always_ff @(posedge clk) begin
    if (rst || !reset_req_q) begin
      pulse_clocks <= '0;
    end else if (pulse_clocks != 8'hFF) begin
      pulse_clocks <= pulse_clocks + 1'b1;
    end
  end

  a_no_trip_without_cause :
  assert property (@(posedge clk) disable iff (rst || !started) tripped_q == (cause_q != '0))
  else $error("wdt_core: trip flag and cause disagree");

  a_trip_on_event :
  assert property (@(posedge clk) disable iff (rst || !started) !tripped_q |=> tripped_q == ($past(
      expected_events
  ) != '0))
  else $error("wdt_core: trip without an event, or an event without a trip");

  a_cause_matches_event :
  assert property (@(posedge clk) disable iff (rst || !started) $rose(
      tripped_q
  ) |-> cause_q == $past(
      expected_events
  ))
  else $error("wdt_core: cause is not the set of events of the trip edge");

  a_event_vector :
  assert property (@(posedge clk) disable iff (rst || !started)
    trip_events == expected_events && !(trip_events[CauseEarlyBit] && trip_events[CauseLateBit]))
  else $error("wdt_core: trip event vector wrong, or early and late together");

  // A reset is taken at one edge at least (Reset conditioning): the properties over
  // two edges below hold from every edge out of reset to the next, !$past(rst).
  a_cause_stable :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      tripped_q && !rst
  ) |-> tripped_q && (cause_q == $past(
      cause_q
  )))
  else $error("wdt_core: trip flag or cause changed after the trip");

  a_enabled_sticky :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      enabled_q && !rst
  ) |-> enabled_q)
  else $error("wdt_core: watchdog disabled after being enabled");

  a_state_frozen_after_trip :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      tripped_q && !rst
  ) |-> $stable(
      count_q
  ) && $stable(
      prescale_q
  ) && $stable(
      phase_q
  ) && $stable(
      active_q
  ) && $stable(
      warn_q
  ))
  else $error("wdt_core: window state moved after the trip");

  a_reset_request_on_trip :
  assert property (@(posedge clk) disable iff (rst || !started) $rose(
      reset_req_q
  ) |-> $rose(
      tripped_q
  ))
  else $error("wdt_core: reset request without a trip");

  a_reset_request_on_every_trip :
  assert property (@(posedge clk) disable iff (rst || !started) $rose(
      tripped_q
  ) |-> $rose(
      reset_req_q
  ))
  else $error("wdt_core: trip without a reset request");

  a_reset_request_length :
  assert property (@(posedge clk) disable iff (rst || !started) $fell(
      reset_req_q
  ) && !$past(
      rst
  ) |-> $past(
      pulse_clocks
  ) == 8'(ResetPulseCycles - 1))
  else $error("wdt_core: reset request not ResetPulseCycles clocks long");

  a_reset_request_bounded :
  assert property (@(posedge clk) disable iff (rst || !started)
    pulse_clocks <= 8'(ResetPulseCycles))
  else $error("wdt_core: reset request longer than ResetPulseCycles clocks");

  a_warn_definition :
  assert property (@(posedge clk) disable iff (rst || !started) warn_q == warn_expected)
  else $error("wdt_core: warning does not match the window state");

  a_window_range :
  assert property (@(posedge clk) disable iff (rst || !started)
    ((phase_q == PhaseClosed) -> (count_q < active_q.closed_ticks || !enabled_q))
      && ((phase_q == PhaseOpen) -> (count_q < open_length))
      && (prescale_q <= active_q.prescale))
  else $error("wdt_core: window state out of range");

  a_idle_until_enabled :
  assert property (@(posedge clk) disable iff (rst || !started)
    !enabled_q |-> (count_q == '0) && (prescale_q == '0) && (phase_q == PhaseClosed) && !warn_q)
  else $error("wdt_core: counting while not enabled");

  a_frozen_holds :
  assert property (@(posedge clk) disable iff (rst || !started) frozen && !window_start |=> $stable(
      count_q
  ) && $stable(
      prescale_q
  ) && $stable(
      phase_q
  ))
  else $error("wdt_core: counter moved while frozen");

  c_trip_early :
  cover property (@(posedge clk) disable iff (rst) $rose(tripped_q) && cause_q[0]);
  c_trip_late :
  cover property (@(posedge clk) disable iff (rst) $rose(tripped_q) && cause_q[1]);
  c_trip_bad_key :
  cover property (@(posedge clk) disable iff (rst) $rose(tripped_q) && cause_q[2]);
  c_warn :
  cover property (@(posedge clk) disable iff (rst) $rose(warn_q));
  c_frozen :
  cover property (@(posedge clk) disable iff (rst) enabled_q && frozen);

endmodule

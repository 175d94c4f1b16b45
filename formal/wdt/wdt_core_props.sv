// wdt_core_props: the trip-cause properties of wdt_core as clocked immediate
// assertions for SymbiYosys, bound into wdt_core. The events are restated
// by wdt_cause_ref from the specification's trip causes: no trip without a
// cause, a trip at every event, the cause is the set of events of the trip
// edge, and it never changes while tripped.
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

  logic [CauseWidth-1:0] events;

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
      .event_kind (event_word.kind),
      .bad_key    (bad_key),
      .halted     (halted),
      .events     (events)
  );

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

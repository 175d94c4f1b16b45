// dualch_pair_props: one pair's safety rules as clocked immediate assertions
// for SymbiYosys, bound into dualch_pair: release only in RELEASED and after a
// clock enabled, OK and free of a fault condition; FAULT entered only by a
// fault condition, left only by a successful clear, to READY; CAUSE set
// exactly in FAULT; DEMAND_SEEN only in FAULT; both timers 0 in FAULT.
module dualch_pair_props
  import dualch_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            tick,
    input dualch_config_t                  pair_config,
    input logic           [TimerWidth-1:0] disc_time,
    input logic           [TimerWidth-1:0] rst_max,
    input logic                            clear,
    input logic                            level_a,
    input logic                            level_b,
    input logic                            level_btn,
    input dualch_state_e                   state_q,
    input logic                            demand_seen_q,
    input logic           [CauseWidth-1:0] cause_q,
    input logic           [TimerWidth-1:0] disc_count_q,
    input logic           [TimerWidth-1:0] hold_count_q,
    input logic                            release_q,
    input logic                            fault_q
);

  logic past_valid = 1'b0;
  logic past_rst;
  logic past_release_allowed;
  logic past_stay_in_fault;
  logic past_successful_clear;
  logic past_stay_out_of_fault;

  logic ok;
  logic discrepant;
  logic in_fault;
  logic fault_condition;
  logic successful_clear;

  // The chapter's channel states, written out per mode
  assign ok = pair_config.antivalent ? (level_a && !level_b) : (level_a && level_b);
  assign discrepant = pair_config.antivalent ? (level_a == level_b) : (level_a != level_b);
  assign in_fault = (state_q == StateFault);
  assign fault_condition = pair_config.enable && !in_fault && tick
      && ((discrepant && (disc_count_q >= disc_time))
          || (pair_config.start_manual && level_btn && (hold_count_q >= rst_max)));
  assign successful_clear = in_fault && clear && demand_seen_q && !level_btn;

  always_ff @(posedge clk) begin
    past_valid             <= 1'b1;
    past_rst               <= rst;
    past_release_allowed   <= pair_config.enable && ok && !fault_condition;
    past_stay_in_fault     <= in_fault && !successful_clear;
    past_successful_clear  <= successful_clear;
    past_stay_out_of_fault <= !in_fault && !fault_condition;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst) begin
      a_release_needs_ok :
      assert (!release_q || ((state_q == StateReleased) && past_release_allowed));
      a_fault_left_by_clear : assert (!past_stay_in_fault || in_fault);
      a_clear_to_ready :
      assert (!past_successful_clear || ((state_q == StateReady) && (cause_q == '0)));
      a_fault_entry : assert (!past_stay_out_of_fault || !in_fault);
    end
    if (past_valid && !rst) begin
      a_release_is_state : assert (release_q == (state_q == StateReleased));
      a_fault_is_state : assert (fault_q == in_fault);
      a_cause_in_fault : assert ((cause_q != '0) == in_fault);
      a_demand_seen_in_fault : assert (!demand_seen_q || in_fault);
      a_timers_zero_in_fault : assert (!in_fault || ((disc_count_q == '0) && (hold_count_q == '0)));
    end
  end

endmodule

// dualch_pair_checker: the safety rules of one pair: release only in RELEASED
// and only after a clock with the pair enabled and OK; release drops the clock
// after OK is lost or a fault condition appears; FAULT entered only by a fault
// condition and left only by a successful clear; the timers' invariants.
// The terms are computed here from the chapter, not taken from the design.
module dualch_pair_checker
  import dualch_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            tick,
    input dualch_config_t                  pair_config,
    input logic           [TimerWidth-1:0] disc_time,
    input logic           [TimerWidth-1:0] rst_min,
    input logic           [TimerWidth-1:0] rst_max,
    input logic                            config_write,
    input logic                            clear,
    input logic                            level_a,
    input logic                            level_b,
    input logic                            level_btn,
    input dualch_state_e                   state_q,
    input logic                            demand_seen_q,
    input logic           [CauseWidth-1:0] cause_q,
    input logic           [TimerWidth-1:0] disc_count_q,
    input logic           [TimerWidth-1:0] hold_count_q,
    input logic                            btn_prev_q,
    input logic                            release_q,
    input logic                            fault_q,
    input logic                            state_change,
    input logic                            short_press
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  logic enabled;
  logic manual;
  logic in_fault;
  logic ok;
  logic demand;
  logic discrepant;
  logic disc_condition;
  logic supervised;
  logic stuck_condition;
  logic fault_condition;
  logic press_end;
  logic successful_clear;
  logic press_in_ready;  // the running press has been in READY with OK throughout
  logic press_start;

  // The chapter's table of channel states, written out per mode
  always_comb begin
    if (pair_config.antivalent) begin
      ok         = level_a && !level_b;
      demand     = !level_a && level_b;
      discrepant = level_a == level_b;
    end else begin
      ok         = level_a && level_b;
      demand     = !level_a && !level_b;
      discrepant = level_a != level_b;
    end
  end

  assign enabled = pair_config.enable;
  assign manual = pair_config.start_manual;
  assign in_fault = (state_q == StateFault);
  assign disc_condition = enabled && !in_fault && discrepant && tick && (disc_count_q >= disc_time);
  assign supervised = enabled && manual && !in_fault;
  assign stuck_condition = supervised && level_btn && tick && (hold_count_q >= rst_max);
  assign fault_condition = disc_condition || stuck_condition;
  assign press_end = supervised && !level_btn && btn_prev_q;
  assign successful_clear = in_fault && clear && demand_seen_q && !level_btn;
  assign press_start = level_btn && !btn_prev_q;

  // The checker's own record of whether the running press began and stayed
  // in READY with OK, so a manual release can be checked against it.
  always @(posedge clk) begin
    if (rst) begin
      press_in_ready <= 1'b0;
    end else begin
      press_in_ready <= supervised && level_btn && (state_q == StateReady) && ok
          && (press_in_ready || press_start);
    end
  end

  // Outputs
  a_release_is_state :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    release_q == (state_q == StateReleased))
  else $error("dualch_pair: release flop differs from state RELEASED");

  a_fault_is_state :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    fault_q == (state_q == StateFault))
  else $error("dualch_pair: fault flop differs from state FAULT");

  // Release: only after a clock with the pair enabled, OK and free of a fault
  // condition; so it drops the clock after OK is lost or a fault condition.
  a_release_needs_ok :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !(enabled && ok) || fault_condition |=> !release_q)
  else $error("dualch_pair: release in the clock after not OK, disabled or a fault condition");

  a_manual_release_by_press :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    (state_q == StateReady) && manual
        && !(press_end && (hold_count_q >= rst_min) && press_in_ready) |=> !release_q)
  else $error("dualch_pair: manual release without a valid press made in READY with OK");

  a_auto_release :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    (state_q == StateReady) && !manual && enabled && ok && !config_write && !fault_condition
        |=> release_q)
  else $error("dualch_pair: automatic start missed in READY with OK");

  a_released_left_when_not_ok :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    (state_q == StateReleased) && !ok && !fault_condition |=> state_q == StateWaitDemand)
  else $error("dualch_pair: RELEASED not left for WAIT_DEMAND when OK was lost");

  // FAULT: entered only by a fault condition, left only by a successful clear.
  a_fault_entry :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !in_fault && !fault_condition |=> state_q != StateFault)
  else $error("dualch_pair: FAULT entered without a fault condition");

  a_fault_condition_enters :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    fault_condition |=> (state_q == StateFault) && !demand_seen_q
        && cause_q[CauseDiscrepancyBit] == $past(
      disc_condition && !pair_config.antivalent
  ) && cause_q[CauseAntivalenceBit] == $past(
      disc_condition && pair_config.antivalent
  ) && cause_q[CauseResetStuckBit] == $past(
      stuck_condition
  ))
  else $error("dualch_pair: a fault condition did not enter FAULT with its cause");

  a_fault_left_by_clear :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    in_fault && !successful_clear |=> state_q == StateFault && cause_q == $past(
      cause_q
  ))
  else $error("dualch_pair: FAULT left, or its cause changed, without a successful clear");

  a_clear_to_ready :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    successful_clear |=> (state_q == StateReady) && (cause_q == '0) && !demand_seen_q)
  else $error("dualch_pair: a successful clear did not go to READY with CAUSE cleared");

  a_cause_in_fault :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (cause_q != '0) == in_fault)
  else $error("dualch_pair: CAUSE set outside FAULT, or FAULT without a cause");

  a_demand_seen_in_fault :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) demand_seen_q |-> in_fault)
  else $error("dualch_pair: DEMAND_SEEN outside FAULT");

  a_demand_seen_set :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    in_fault && !successful_clear |=> demand_seen_q == $past(
      demand_seen_q || demand
  ))
  else $error("dualch_pair: DEMAND_SEEN does not record a demand in FAULT");

  // Disable and configuration writes
  a_disabled_waits :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !in_fault && (!enabled || config_write) && !fault_condition |=> state_q == StateWaitDemand)
  else $error("dualch_pair: disabled or reconfigured pair not returned to WAIT_DEMAND");

  a_state_change :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 1'b1 |=> (state_q != $past(
      state_q
  )) == $past(
      state_change
  ))
  else $error("dualch_pair: state-change event differs from a change of STATE");

  // Timers
  a_timers_zero_in_fault :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    in_fault |-> (disc_count_q == '0) && (hold_count_q == '0))
  else $error("dualch_pair: a timer runs in FAULT");

  a_disc_idle_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !(enabled && !in_fault && discrepant) |=> disc_count_q == '0)
  else $error("dualch_pair: discrepancy count not cleared outside a discrepant run");

  a_disc_steps :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    enabled && !in_fault && discrepant && !fault_condition
        |=> disc_count_q == $past(
      disc_count_q
  ) + TimerWidth'($past(
      tick
  )))
  else $error("dualch_pair: discrepancy count did not count exactly the ticks");

  a_hold_idle_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !(supervised && level_btn) |=> hold_count_q == '0)
  else $error("dualch_pair: button count not cleared outside a supervised press");

  a_hold_steps :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    supervised && level_btn && !fault_condition
        |=> hold_count_q == $past(
      hold_count_q
  ) + TimerWidth'($past(
      tick
  )))
  else $error("dualch_pair: button count did not count exactly the ticks");

  a_short_press :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    short_press == (press_end && (hold_count_q < rst_min)))
  else $error("dualch_pair: short press differs from a supervised press end below RST_MIN");

  c_release_auto :
  cover property (@(posedge clk) disable iff (rst) !manual ##1 release_q);
  c_release_manual :
  cover property (@(posedge clk) disable iff (rst) manual && (state_q == StateReady) ##1 release_q);
  c_discrepancy_fault :
  cover property (@(posedge clk) disable iff (rst) disc_condition && !pair_config.antivalent);
  c_antivalence_fault :
  cover property (@(posedge clk) disable iff (rst) disc_condition && pair_config.antivalent);
  c_stuck_fault :
  cover property (@(posedge clk) disable iff (rst) stuck_condition);
  c_fault_from_released :
  cover property (@(posedge clk) disable iff (rst) (state_q == StateReleased) && fault_condition);
  c_successful_clear :
  cover property (@(posedge clk) disable iff (rst) successful_clear);
  c_clear_refused_no_demand :
  cover property (@(posedge clk) disable iff (rst) in_fault && clear && !demand_seen_q);
  c_clear_refused_button :
  cover property (@(posedge clk) disable iff (rst) in_fault && clear && demand_seen_q && level_btn);
  c_short_press :
  cover property (@(posedge clk) disable iff (rst) short_press);
  c_press_before_ok :
  cover property (@(posedge clk) disable iff (rst)
    (state_q == StateReady) && ok && press_end && (hold_count_q >= rst_min) && !press_in_ready);
  c_config_write_released :
  cover property (@(posedge clk) disable iff (rst) (state_q == StateReleased) && config_write);

endmodule

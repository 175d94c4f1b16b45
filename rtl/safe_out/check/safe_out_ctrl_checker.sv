// safe_out_ctrl_checker: the safe state holds the safe values, no exit while
// a cause is active and none but by the unlock, sticky causes and fault
// masks, one test pulse at a time on an eligible output only, and the
// prescale counts of the pulse and slot timers within PRESCALE.
module safe_out_ctrl_checker
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    safe_q,
    input logic [  CauseWidth-1:0] cause_q,
    input logic [  CauseWidth-1:0] active,
    input logic [FAULT_INPUTS-1:0] fault_cause_q,
    input logic [FAULT_INPUTS-1:0] fault_sync,
    input logic                    sw_request,
    input logic [     OUTPUTS-1:0] rb_fault_q,
    input logic [     OUTPUTS-1:0] tp_fault_q,
    input logic [     OUTPUTS-1:0] command_q,
    input logic [     OUTPUTS-1:0] out_q,
    input logic [   TimeWidth-1:0] settle_q,          // settle ticks
    input logic [   TimeWidth-1:0] settle_time,
    input logic [   TimeWidth-1:0] prescale,
    input logic [   TimeWidth-1:0] pulse_prescale_q,
    input logic [   TimeWidth-1:0] slot_prescale_q,
    input logic                    pulse_q,
    input logic [   SlotWidth-1:0] slot_q,
    input logic [     OUTPUTS-1:0] tp_enable,
    input logic [     OUTPUTS-1:0] readback_sync,
    input logic                    wdt_trip_sync,
    input logic                    lockstep_sync,
    input logic                    safe_req_sync,
    input logic                    unlock
);

  // The first edge of a clock may come before reset has reached the flops.
  bit started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  logic [CauseWidth-1:0] active_ref;
  logic [   OUTPUTS-1:0] rb_bits;
  logic [   OUTPUTS-1:0] tp_bits;
  logic [   OUTPUTS-1:0] slot_mask;

  assign slot_mask = OUTPUTS'(1) << slot_q;

  safe_out_cause_ref #(
      .OUTPUTS     (OUTPUTS),
      .FAULT_INPUTS(FAULT_INPUTS)
  ) u_cause_ref (
      .safe_q       (safe_q),
      .settle_q     (settle_q),
      .settle_time  (settle_time),
      .pulse_q      (pulse_q),
      .slot_q       (slot_q),
      .out_q        (out_q),
      .readback_sync(readback_sync),
      .wdt_trip_sync(wdt_trip_sync),
      .lockstep_sync(lockstep_sync),
      .safe_req_sync(safe_req_sync),
      .sw_request   (sw_request),
      .fault_sync   (fault_sync),
      .active       (active_ref),
      .rb_bits      (rb_bits),
      .tp_bits      (tp_bits)
  );

  a_safe_values :
  assert property (@(posedge clk) disable iff (rst || !started)
    safe_q |-> (out_q == SAFE_VALUE) && (command_q == SAFE_VALUE))
  else $error("safe_out: an output register differs from its safe value in the safe state");

  a_active_matches_ref :
  assert property (@(posedge clk) disable iff (rst || !started) active == active_ref)
  else $error("safe_out: active causes differ from the cause table");

  a_no_exit_with_cause :
  assert property (@(posedge clk) disable iff (rst || !started) (active_ref != '0) |=> safe_q)
  else $error("safe_out: not in the safe state after an active cause");

  a_exit_only_by_unlock :
  assert property (@(posedge clk) disable iff (rst || !started) safe_q && !unlock |=> safe_q)
  else $error("safe_out: safe state left without the unlock");

  a_unlock_clears :
  assert property (@(posedge clk) disable iff (rst || !started)
    safe_q && unlock && (active_ref == '0) |=> !safe_q && (cause_q == '0)
      && (fault_cause_q == '0) && (rb_fault_q == '0) && (tp_fault_q == '0))
  else $error("safe_out: an accepted unlock did not clear the safe state and causes");

  a_cause_latched :
  assert property (@(posedge clk) disable iff (rst || !started) 1'b1 |=> ((cause_q & $past(
      active_ref
  )) == $past(
      active_ref
  )) && ((rb_fault_q & $past(
      rb_bits
  )) == $past(
      rb_bits
  )) && ((tp_fault_q & $past(
      tp_bits
  )) == $past(
      tp_bits
  )))
  else $error("safe_out: an active cause or failing bit not latched");

  a_cause_sticky :
  assert property (@(posedge clk) disable iff (rst || !started)
    !(safe_q && unlock) |=> ((cause_q & $past(
      cause_q
  )) == $past(
      cause_q
  )) && ((rb_fault_q & $past(
      rb_fault_q
  )) == $past(
      rb_fault_q
  )) && ((tp_fault_q & $past(
      tp_fault_q
  )) == $past(
      tp_fault_q
  )))
  else $error("safe_out: a cause or fault bit cleared without the unlock");

  a_fault_cause_latched :
  assert property (@(posedge clk) disable iff (rst || !started) 1'b1 |=> ((fault_cause_q & $past(
      fault_sync
  )) == $past(
      fault_sync
  )))
  else $error("safe_out: an active fault input not latched");

  a_fault_cause_sticky :
  assert property (@(posedge clk) disable iff (rst || !started)
    !(safe_q && unlock) |=> ((fault_cause_q & $past(
      fault_cause_q
  )) == $past(
      fault_cause_q
  )))
  else $error("safe_out: a fault-input cause cleared without the unlock");

  a_fault_summary :
  assert property (@(posedge clk) disable iff (rst || !started)
    cause_q[CauseFaultBit] == (fault_cause_q != '0))
  else $error("safe_out: CAUSE fault bit differs from FAULT_CAUSE");

  a_prescale_range :
  assert property (@(posedge clk) disable iff (rst || !started)
    !safe_q |-> (pulse_prescale_q <= prescale) && (slot_prescale_q <= prescale))
  else $error("safe_out: a prescale count above PRESCALE outside the safe state");

  a_pulse_shape :
  assert property (@(posedge clk) disable iff (rst || !started)
    !safe_q |-> (out_q == (command_q & ~(pulse_q ? slot_mask : '0))))
  else $error("safe_out: output register is not the command with one pulse applied");

  a_pulse_eligible :
  assert property (@(posedge clk) disable iff (rst || !started) $rose(
      pulse_q
  ) |-> (($past(
      command_q & tp_enable
  ) & slot_mask) != '0))
  else $error("safe_out: a pulse on an output that is off or not enabled");

  a_no_pulse_in_safe :
  assert property (@(posedge clk) disable iff (rst || !started) safe_q |-> !pulse_q)
  else $error("safe_out: a test pulse in the safe state");

  a_slot_range :
  assert property (@(posedge clk) disable iff (rst || !started) int'(slot_q) < OUTPUTS)
  else $error("safe_out: slot index out of range");

  c_enter_from_each_cause :
  cover property (@(posedge clk) disable iff (rst) !safe_q && (active_ref != '0));
  c_readback_fault :
  cover property (@(posedge clk) disable iff (rst) !safe_q && (rb_bits != '0));
  c_test_pulse_fault :
  cover property (@(posedge clk) disable iff (rst) !safe_q && (tp_bits != '0));
  c_unlock :
  cover property (@(posedge clk) disable iff (rst) safe_q && unlock);
  c_pulse :
  cover property (@(posedge clk) disable iff (rst) $rose(pulse_q));
  c_software_request :
  cover property (@(posedge clk) disable iff (rst) !safe_q && sw_request);
  c_fault_input :
  cover property (@(posedge clk) disable iff (rst) !safe_q && (fault_sync != '0));
  c_prescaled_pulse :
  cover property (@(posedge clk) disable iff (rst)
    pulse_q && (prescale != '0) && (pulse_prescale_q == prescale));

endmodule

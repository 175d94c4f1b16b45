// safe_out_ctrl_props: the formal properties of safe_out_ctrl as clocked
// immediate assertions for SymbiYosys: the safe state holds the safe values,
// no exit while a cause is active, and no exit but by an unlock; the CAUSE
// fault bit summarizes FAULT_CAUSE. The causes are restated by
// safe_out_cause_ref from the specification's cause table; the covers show
// that the unlock, the pulses, each fault and each request are reachable.
module safe_out_ctrl_props
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    safe_q,
    input logic [  CauseWidth-1:0] active,
    input logic [  CauseWidth-1:0] cause_q,
    input logic [FAULT_INPUTS-1:0] fault_cause_q,
    input logic [FAULT_INPUTS-1:0] fault_sync,
    input logic                    sw_request,
    input logic [     OUTPUTS-1:0] command_q,
    input logic [     OUTPUTS-1:0] out_q,
    input logic [   TimeWidth-1:0] settle_q,
    input logic [   TimeWidth-1:0] settle_time,
    input logic                    pulse_q,
    input logic [   SlotWidth-1:0] slot_q,
    input logic [     OUTPUTS-1:0] readback_sync,
    input logic                    wdt_trip_sync,
    input logic                    lockstep_sync,
    input logic                    safe_req_sync,
    input logic                    unlock
);

  logic                  past_valid = 1'b0;
  logic                  past_safe;
  logic                  past_cause_active;
  logic                  past_unlock;

  logic [CauseWidth-1:0] active_ref;
  logic [   OUTPUTS-1:0] rb_bits;
  logic [   OUTPUTS-1:0] tp_bits;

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

  always_ff @(posedge clk) begin
    past_valid        <= 1'b1;
    past_safe         <= safe_q;
    past_cause_active <= active_ref != '0;
    past_unlock       <= unlock;
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      a_safe_values : assert (!safe_q || ((out_q == SAFE_VALUE) && (command_q == SAFE_VALUE)));
      a_no_exit_with_cause : assert (!past_cause_active || safe_q);
      a_exit_only_by_unlock : assert (!past_safe || safe_q || (past_unlock && !past_cause_active));
      if (!rst) begin
        a_active_matches_ref : assert (active == active_ref);
        a_fault_summary : assert (cause_q[CauseFaultBit] == (fault_cause_q != '0));
      end
    end
  end

  // Reachability, so that none of the assertions above holds vacuously.
  always_ff @(posedge clk) begin
    if (past_valid && !rst) begin
      c_unlock : cover (past_safe && !safe_q);
      c_pulse : cover (!safe_q && pulse_q);
      c_test_pulse_fault : cover (!safe_q && (tp_bits != '0));
      c_readback_fault : cover (!safe_q && (rb_bits != '0));
      c_safe_request : cover (!safe_q && safe_req_sync);
      c_software_request : cover (!safe_q && sw_request);
      c_fault_input : cover (!safe_q && (fault_sync != '0));
    end
  end

endmodule

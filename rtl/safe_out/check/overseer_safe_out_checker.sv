// overseer_safe_out_checker: the pins. Safe values on every output in the
// safe state and, without a clock, while the safe request or the gates' reset
// is applied; each synchronizer output is its input two edges earlier (the
// safe request's capture and synchronizer have their own checker).
module overseer_safe_out_checker #(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    gate_rst,
    input logic [     OUTPUTS-1:0] out_drive,
    input logic                    safe_state,
    input logic                    safe_req_n,
    input logic [     OUTPUTS-1:0] readback,
    input logic [     OUTPUTS-1:0] readback_sync,
    input logic                    wdt_trip,
    input logic                    wdt_trip_sync,
    input logic                    lockstep_error,
    input logic                    lockstep_sync,
    input logic [FAULT_INPUTS-1:0] fault_in,
    input logic [FAULT_INPUTS-1:0] fault_sync
);

  // The first edge of a clock may come before reset has reached the flops.
  bit started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // No clock needed: checked whenever the pin, the gates' reset (asserted at
  // once, force_safe with the pin) or an output moves.
  always_comb begin
    if (!safe_req_n || gate_rst) begin
      a_forced_safe :
      assert final (out_drive == SAFE_VALUE)
      else $error("safe_out: output not at its safe value while forced");
    end
  end

  a_safe_state_outputs :
  assert property (@(posedge clk) disable iff (rst || !started)
    safe_state |-> out_drive == SAFE_VALUE)
  else $error("safe_out: output pin differs from its safe value in the safe state");

  a_readback_crossing :
  assert property (@(posedge clk) disable iff (rst || !started) ##2 readback_sync == $past(
      readback, 2
  ))
  else $error("safe_out: readback not through its two-flop synchronizer");

  a_wdt_trip_crossing :
  assert property (@(posedge clk) disable iff (rst || !started) ##2 wdt_trip_sync == $past(
      wdt_trip, 2
  ))
  else $error("safe_out: wdt_trip not through its two-flop synchronizer");

  a_lockstep_crossing :
  assert property (@(posedge clk) disable iff (rst || !started) ##2 lockstep_sync == $past(
      lockstep_error, 2
  ))
  else $error("safe_out: lockstep_error not through its two-flop synchronizer");

  a_fault_crossing :
  assert property (@(posedge clk) disable iff (rst || !started) ##2 fault_sync == $past(
      fault_in, 2
  ))
  else $error("safe_out: fault_in not through its two-flop synchronizer");

  c_forced_outside_safe :
  cover property (@(posedge clk) disable iff (rst) !safe_req_n && !safe_state);

endmodule

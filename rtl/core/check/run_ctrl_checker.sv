// run_ctrl_checker: halted and running complementary, faulted implies halted,
// the fault latch holds until a core reset, the run state changes only at a
// boundary, a start or a reset, a step takes one instruction, and a halt
// request is served within 4 clocks; RUN and STEP are ignored during the RAM
// initialization.
module run_ctrl_checker
  import overseer_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      halt_req,
    input logic                      run_req,
    input logic                      step_req,
    input logic                      reset_req,
    input logic                      running,
    input logic                      halted,
    input logic                      faulted,
    input logic [FaultCodeWidth-1:0] fault_code,
    input logic [       PcWidth-1:0] fault_pc,
    input logic                      boundary,
    input logic                      boot_wait,
    input logic                      ram_init_busy
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  localparam int unsigned HaltLatencyMax = 4;

  // Clocks since a halt request reached a running core.
  logic       halt_waiting_q;
  logic [2:0] halt_wait_q;

  always_ff @(posedge clk) begin
    if (rst || reset_req || halted) begin
      halt_waiting_q <= 1'b0;
      halt_wait_q    <= '0;
    end else if (halt_req || halt_waiting_q) begin
      halt_waiting_q <= 1'b1;
      halt_wait_q    <= halt_wait_q + 1'b1;
    end
  end

  a_complementary :
  assert property (@(posedge clk) disable iff (checks_off) running == !halted)
  else $error("run_ctrl: running and halted not complementary");

  a_faulted_halted :
  assert property (@(posedge clk) disable iff (checks_off) faulted |-> halted)
  else $error("run_ctrl: faulted but not halted");

  a_faulted_code :
  assert property (@(posedge clk) disable iff (checks_off) faulted == (fault_code != FAULT_NONE))
  else $error("run_ctrl: faulted and fault code disagree");

  a_fault_latched :
  assert property (@(posedge clk) disable iff (checks_off) faulted && !reset_req |=> faulted && $stable(
      fault_code
  ) && $stable(
      fault_pc
  ))
  else $error("run_ctrl: fault latch changed without a core reset");

  a_faulted_ignores_start :
  assert property (@(posedge clk) disable iff (checks_off) faulted && !reset_req |=> halted)
  else $error("run_ctrl: faulted core left halted");

  a_halt_at_boundary :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      halted
  ) |-> $past(
      boundary
  ) || $past(
      reset_req
  ) || $past(
      rst
  ))
  else $error("run_ctrl: halted rose outside a boundary");

  a_start_on_request :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      halted
  ) |-> $past(
      run_req
  ) || $past(
      step_req
  ) || $past(
      boot_wait
  ))
  else $error("run_ctrl: halted fell without a request");

  a_init_ignores_start :
  assert property (@(posedge clk) disable iff (checks_off) ram_init_busy |-> halted)
  else $error("run_ctrl: the core started before the RAM initialization ended");

  a_reset_halts :
  assert property (@(posedge clk) disable iff (checks_off) reset_req |=> halted && !faulted)
  else $error("run_ctrl: a core reset did not leave the core halted and unfaulted");

  a_step_one_instruction :
  assert property (@(posedge clk) disable iff (checks_off || reset_req)
      halted && !faulted && !ram_init_busy && step_req && !run_req |=> running [*4] ##1 halted)
  else $error("run_ctrl: a step did not run exactly one instruction");

  a_halt_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      halt_waiting_q && (32'(halt_wait_q) >= HaltLatencyMax) |-> halted)
  else $error("run_ctrl: halt request not served within 4 clocks");

endmodule

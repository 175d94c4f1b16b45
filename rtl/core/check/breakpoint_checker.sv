// breakpoint_checker: an instruction at an enabled breakpoint never reaches
// its boundary after a start unless it is the first instruction of that start
// (the start PC is tracked here); every halt at a boundary has a cause (a
// breakpoint at the new PC, a HALT request or a step) and the halt-cause
// register records the first in the specification's order; a fault records
// FAULT, a core reset RESET; the cause changes only when the core stops.
module breakpoint_checker
  import overseer_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    init_busy,
    input logic                                    running,
    input logic                                    halted,
    input logic                                    faulted,
    input logic                                    boundary,
    input logic                                    squash,
    input logic                                    halt_req,
    input logic                                    step_req,
    input logic                                    reset_req,
    input logic [        PcWidth-1:0]              pc,
    input logic [BreakpointCount-1:0][PcWidth-1:0] bp_addr,
    input logic [BreakpointCount-1:0]              bp_enable,
    input logic [ HaltCauseWidth-1:0]              halt_cause
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  logic [        PcWidth-1:0] start_pc_q;
  logic                       first_slot_q;  // the slot started by RUN, STEP or the strap
  logic                       halt_seen_q;  // a HALT request reached the running core
  logic                       stepping_q;
  logic [BreakpointCount-1:0] at_breakpoint;

  for (genvar bp = 0; bp < BreakpointCount; bp++) begin : g_match
    assign at_breakpoint[bp] = bp_enable[bp] && (pc == bp_addr[bp]);
  end

  always_ff @(posedge clk) begin
    if (rst || reset_req) begin
      first_slot_q <= 1'b0;
      halt_seen_q  <= 1'b0;
      stepping_q   <= 1'b0;
      start_pc_q   <= '0;
    end else if (halted) begin
      first_slot_q <= 1'b1;
      start_pc_q   <= pc;
      halt_seen_q  <= 1'b0;
      stepping_q   <= step_req;
    end else begin
      if (boundary) begin
        first_slot_q <= 1'b0;
      end
      if (halt_req) begin
        halt_seen_q <= 1'b1;
      end
    end
  end

  // PC in Q4 is the address of the instruction in its slot.
  a_breakpoint_not_executed :
  assert property (@(posedge clk) disable iff (checks_off)
      boundary && !squash && (|at_breakpoint) |-> first_slot_q && (pc == start_pc_q))
  else $error("breakpoint: instruction at breakpoint %0h reached its boundary", pc);

  // The previous clock, sampled here: was it a boundary, and had a HALT
  // request or a step reached the running core by then.
  logic halted_prev_q;
  logic boundary_prev_q;
  logic requested_prev_q;
  logic stepping_prev_q;
  logic stop_at_boundary;
  logic stop_requested;

  always_ff @(posedge clk) begin
    halted_prev_q    <= halted;
    boundary_prev_q  <= boundary;
    requested_prev_q <= halt_req || halt_seen_q;
    stepping_prev_q  <= stepping_q;
  end

  assign stop_at_boundary = halted && !halted_prev_q && boundary_prev_q && !faulted;
  assign stop_requested   = requested_prev_q;

  a_halt_has_cause :
  assert property (@(posedge clk) disable iff (checks_off)
      stop_at_boundary |-> (|at_breakpoint) || stop_requested || stepping_prev_q)
  else $error("breakpoint: the core halted at a boundary without a cause");

  a_cause_break0 :
  assert property (@(posedge clk) disable iff (checks_off)
      stop_at_boundary && at_breakpoint[0] |-> (halt_cause == HALT_CAUSE_BREAK0))
  else $error("breakpoint: halt at breakpoint 0, cause %0d", halt_cause);

  a_cause_break1 :
  assert property (@(posedge clk) disable iff (checks_off)
      stop_at_boundary && !at_breakpoint[0] && at_breakpoint[1] |-> (halt_cause == HALT_CAUSE_BREAK1))
  else $error("breakpoint: halt at breakpoint 1, cause %0d", halt_cause);

  a_cause_halt :
  assert property (@(posedge clk) disable iff (checks_off)
      stop_at_boundary && !(|at_breakpoint) && stop_requested |-> (halt_cause == HALT_CAUSE_HALT))
  else $error("breakpoint: halt on a HALT request, cause %0d", halt_cause);

  a_cause_step :
  assert property (@(posedge clk) disable iff (checks_off)
      stop_at_boundary && !(|at_breakpoint) && !stop_requested |-> (halt_cause == HALT_CAUSE_STEP))
  else $error("breakpoint: halt after a step, cause %0d", halt_cause);

  a_cause_fault :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      faulted
  ) |-> (halt_cause == HALT_CAUSE_FAULT))
  else $error("breakpoint: fault latched, cause %0d", halt_cause);

  a_cause_reset :
  assert property (@(posedge clk) disable iff (checks_off) reset_req |=> (halt_cause == HALT_CAUSE_RESET))
  else $error("breakpoint: core reset, cause %0d", halt_cause);

  a_cause_stable :
  assert property (@(posedge clk) disable iff (checks_off) !$past(
      init_busy
  ) && !$past(
      reset_req
  ) && !$rose(
      halted
  ) |-> $stable(
      halt_cause
  ))
  else $error("breakpoint: halt cause changed while the core did not stop");

  a_cause_stable_running :
  assert property (@(posedge clk) disable iff (checks_off) running |-> (halt_cause != HALT_CAUSE_FAULT))
  else $error("breakpoint: cause FAULT while running");

endmodule

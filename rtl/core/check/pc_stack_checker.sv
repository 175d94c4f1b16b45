// pc_stack_checker: SP stays 0..8, no push into a full or pop from an empty
// stack commits, PC and SP change only at a commit, a debug write or a reset,
// the stack entries are zero after a block or core reset, and the PC after a
// boundary follows the next-PC, skip and entry rules.
module pc_stack_checker
  import overseer_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  commit,
    input logic                                  core_reset,
    input logic                                  reg_write_en,
    input logic                                  irq_take,
    input logic                                  halt_at_boundary,
    input logic                                  push,
    input logic                                  pop,
    input logic                                  is_goto,
    input logic                                  is_retfie,
    input logic [      PcWidth-1:0]              jump_target,
    input logic                                  skip,
    input logic                                  write_pcl,
    input logic                                  write_pch,
    input logic [    DataWidth-1:0]              write_data,
    input logic [StackPtrWidth-1:0]              sp,
    input logic [      PcWidth-1:0]              pc,
    input logic [      PcWidth-1:0]              intreg,
    input logic [   StackDepth-1:0][PcWidth-1:0] stack
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  a_sp_range :
  assert property (@(posedge clk) disable iff (checks_off) 32'(sp) <= StackDepth)
  else $error("pc_stack: SP %0d above 8", sp);

  // The reset clock itself is outside the checks; the clock after it is not.
  logic reset_prev_q;

  always_ff @(posedge clk) reset_prev_q <= rst || core_reset;

  a_stack_reset :
  assert property (@(posedge clk) disable iff (checks_off) reset_prev_q |-> (stack == '0))
  else $error("pc_stack: stack entries not zero after a reset");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) commit && push |-> (32'(sp) < StackDepth))
  else $error("pc_stack: push committed at SP = 8");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) commit && pop |-> (sp != '0))
  else $error("pc_stack: pop committed at SP = 0");

  a_push_increments :
  assert property (@(posedge clk) disable iff (checks_off) commit && push && !core_reset |=> (sp == $past(
      sp
  ) + 1'b1))
  else $error("pc_stack: push did not increment SP");

  a_pop_decrements :
  assert property (@(posedge clk) disable iff (checks_off) commit && pop && !core_reset |=> (sp == $past(
      sp
  ) - 1'b1))
  else $error("pc_stack: pop did not decrement SP");

  a_change_at_commit :
  assert property (@(posedge clk) disable iff (checks_off)
      !commit && !reg_write_en && !core_reset |=> $stable(
      {pc, sp, intreg}
  ))
  else $error("pc_stack: PC, SP or IntReg changed outside a commit");

  // The next PC by the rules of the specification, formed here apart from the
  // unit's own selection: sequential (wrapping), CALL/GOTO target, the popped
  // entry, IntReg, or PC+1 with the PCL or PCH bits replaced.
  localparam int unsigned StackIndexWidth = $clog2(StackDepth);

  logic [        PcWidth-1:0] sequential_pc;
  logic [StackIndexWidth-1:0] popped_index;
  logic [        PcWidth-1:0] popped_entry;
  logic [        PcWidth-1:0] expected_next_pc;
  logic [        PcWidth-1:0] after_skipped_pc;
  logic [        PcWidth-1:0] expected_resume_pc;

  assign sequential_pc = PcWidth'(pc + 1'b1);
  assign popped_index  = StackIndexWidth'(sp - 1'b1);
  assign popped_entry  = stack[popped_index];

  always_comb begin
    if (push || is_goto) begin
      expected_next_pc = jump_target;
    end else if (pop) begin
      expected_next_pc = popped_entry;
    end else if (is_retfie) begin
      expected_next_pc = intreg;
    end else if (write_pcl) begin
      expected_next_pc = {sequential_pc[PcWidth-1-:PcHighWidth], write_data};
    end else if (write_pch) begin
      expected_next_pc = {write_data[PcHighWidth-1:0], sequential_pc[PcLowWidth-1:0]};
    end else begin
      expected_next_pc = sequential_pc;
    end
  end

  // A taken skip whose squashed slot is dropped resumes after the skipped word.
  assign after_skipped_pc   = PcWidth'(expected_next_pc + 1'b1);
  assign expected_resume_pc = skip ? after_skipped_pc : expected_next_pc;

  a_next_pc :
  assert property (@(posedge clk) disable iff (checks_off)
      commit && !irq_take && !(skip && halt_at_boundary) |=> (pc == $past(
      expected_next_pc
  )))
  else $error("pc_stack: PC after the boundary is not the next PC");

  a_return_pops :
  assert property (@(posedge clk) disable iff (checks_off) commit && pop && !irq_take |=> (pc == $past(
      popped_entry
  )))
  else $error("pc_stack: PC after a return is not the popped entry");

  a_halt_on_skip :
  assert property (@(posedge clk) disable iff (checks_off)
      commit && skip && halt_at_boundary && !irq_take |=> (pc == $past(
      after_skipped_pc
  )))
  else $error("pc_stack: halt on a taken skip did not stop after the skipped word");

  a_entry_saves_resume_pc :
  assert property (@(posedge clk) disable iff (checks_off) commit && irq_take |=> (pc == IrqVector) && (intreg == $past(
      expected_resume_pc
  )))
  else $error("pc_stack: interrupt entry did not save the resume PC or go to the vector");

endmodule

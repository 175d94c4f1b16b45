// pc_stack: the 11-bit PC, the next-PC selection of the boundary (jumps,
// returns, PCL/PCH computed jumps, interrupt vector), the 8-level return
// stack, IntReg, the skip flag that squashes the next slot to a NOP, and the
// hardware breakpoints compared with the next instruction at the boundary.
module pc_stack
  import overseer_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          core_decode_if.unit   dec,
          core_ctrl_if.pcstack  ctrl,
          core_state_if.pcstack state,
          core_wb_if.pcstack    wb
);

  localparam logic [StackPtrWidth-1:0] StackFull = StackPtrWidth'(StackDepth);
  localparam int unsigned StackIndexWidth = $clog2(StackDepth);

  logic [        PcWidth-1:0]              pc_q;
  logic [        PcWidth-1:0]              intreg_q;
  logic [  StackPtrWidth-1:0]              sp_q;
  logic [     StackDepth-1:0][PcWidth-1:0] stack_q;
  logic                                    skip_pending_q;
  logic [BreakpointCount-1:0][PcWidth-1:0] bp_addr_q;
  logic [BreakpointCount-1:0]              bp_enable_q;

  logic [        PcWidth-1:0]              pc_plus1;
  logic [StackIndexWidth-1:0]              top_index;
  logic [StackIndexWidth-1:0]              push_index;
  logic [        PcWidth-1:0]              top_of_stack;
  logic                                    push;
  logic                                    pop;
  logic [        PcWidth-1:0]              next_pc;
  logic [        PcWidth-1:0]              after_skipped_pc;
  logic [        PcWidth-1:0]              break_pc;
  logic                                    drop_skipped;
  logic [        PcWidth-1:0]              resume_pc;
  logic [        PcWidth-1:0]              boundary_pc;
  logic [StackIndexWidth-1:0]              debug_entry;
  logic                                    debug_stack_write;

  assign pc_plus1                   = pc_q + 1'b1;
  assign push                       = dec.is_call;
  assign pop                        = dec.is_return | dec.is_retlw;
  assign push_index                 = sp_q[StackIndexWidth-1:0];
  assign top_index                  = push_index - 1'b1;
  assign top_of_stack               = stack_q[top_index];

  assign ctrl.fault_stack_overflow  = push & (sp_q == StackFull);
  assign ctrl.fault_stack_underflow = pop & (sp_q == '0);

  always_comb begin
    next_pc = pc_plus1;
    if (dec.is_call || dec.is_goto) begin
      next_pc = dec.jump_target;
    end else if (pop) begin
      next_pc = top_of_stack;
    end else if (dec.is_retfie) begin
      next_pc = intreg_q;
    end else if (wb.write_pcl) begin
      next_pc = {pc_plus1[PcWidth-1-:PcHighWidth], wb.data};
    end else if (wb.write_pch) begin
      next_pc = {wb.data[PcHighWidth-1:0], pc_plus1[PcLowWidth-1:0]};
    end
  end

  // An interrupt entry or a halt at the end of a skipping instruction drops
  // the squashed slot: execution resumes after the skipped instruction.
  assign after_skipped_pc = next_pc + 1'b1;
  assign drop_skipped = wb.skip & (ctrl.irq_take | ctrl.halt_at_boundary);
  assign resume_pc = drop_skipped ? after_skipped_pc : next_pc;
  assign boundary_pc = ctrl.irq_take ? IrqVector : resume_pc;

  // The instruction that would execute next: the vector on an interrupt
  // entry, the word after the skipped one at a taken skip (a halt there drops
  // the squashed slot), else the next PC. run_ctrl uses a hit only at a
  // boundary that commits, where the interrupt entry is the due one.
  always_comb begin
    if (ctrl.irq_due) begin
      break_pc = IrqVector;
    end else if (wb.skip) begin
      break_pc = after_skipped_pc;
    end else begin
      break_pc = next_pc;
    end
  end

  for (genvar bp = 0; bp < BreakpointCount; bp++) begin : g_breakpoint
    assign ctrl.breakpoint_hit[bp] = bp_enable_q[bp] & (bp_addr_q[bp] == break_pc);
  end

  // Breakpoint registers: written only while halted, reset with the core.
  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      bp_addr_q   <= '0;
      bp_enable_q <= '0;
    end else if (ctrl.reg_write_en) begin
      unique case (ctrl.reg_index)
        DbgRegBp0L: bp_addr_q[0][PcLowWidth-1:0] <= ctrl.reg_wdata;
        DbgRegBp0H: bp_addr_q[0][PcWidth-1-:PcHighWidth] <= ctrl.reg_wdata[PcHighWidth-1:0];
        DbgRegBp1L: bp_addr_q[1][PcLowWidth-1:0] <= ctrl.reg_wdata;
        DbgRegBp1H: bp_addr_q[1][PcWidth-1-:PcHighWidth] <= ctrl.reg_wdata[PcHighWidth-1:0];
        DbgRegBpEnable: bp_enable_q <= ctrl.reg_wdata[BreakpointCount-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      pc_q           <= ResetVector;
      sp_q           <= '0;
      intreg_q       <= '0;
      skip_pending_q <= 1'b0;
    end else if (ctrl.commit) begin
      pc_q           <= boundary_pc;
      skip_pending_q <= wb.skip & !drop_skipped;
      if (push) begin
        sp_q <= sp_q + 1'b1;
      end
      if (pop) begin
        sp_q <= sp_q - 1'b1;
      end
      if (ctrl.irq_take) begin
        intreg_q <= resume_pc;
      end
    end else if (ctrl.boundary) begin
      // Fault: the instruction has no effect and the core halts on it.
      skip_pending_q <= 1'b0;
    end else if (ctrl.reg_write_en) begin
      unique case (ctrl.reg_index)
        DbgRegPcl: pc_q[PcLowWidth-1:0] <= ctrl.reg_wdata;
        DbgRegPch: pc_q[PcWidth-1-:PcHighWidth] <= ctrl.reg_wdata[PcHighWidth-1:0];
        DbgRegSp: begin
          if (ctrl.reg_wdata <= DataWidth'(StackDepth)) begin
            sp_q <= ctrl.reg_wdata[StackPtrWidth-1:0];
          end
        end
        DbgRegIntRegL: intreg_q[PcLowWidth-1:0] <= ctrl.reg_wdata;
        DbgRegIntRegH: intreg_q[PcWidth-1-:PcHighWidth] <= ctrl.reg_wdata[PcHighWidth-1:0];
        default: ;
      endcase
    end
  end

  // Stack entries reset with the core, so that everything readable is defined
  // after a reset. Debug indices DbgRegStackFirst .. DbgRegStackLast: entry
  // i at 2i (low byte) and 2i + 1 (high byte).
  assign debug_entry = ctrl.reg_index[StackIndexWidth:1];
  assign debug_stack_write = ctrl.reg_write_en
      && (ctrl.reg_index >= DbgRegStackFirst) && (ctrl.reg_index <= DbgRegStackLast);

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      stack_q <= '0;
    end else if (ctrl.commit && push) begin
      stack_q[push_index] <= pc_plus1;
    end else if (debug_stack_write) begin
      if (ctrl.reg_index[0]) begin
        stack_q[debug_entry][PcWidth-1-:PcHighWidth] <= ctrl.reg_wdata[PcHighWidth-1:0];
      end else begin
        stack_q[debug_entry][PcLowWidth-1:0] <= ctrl.reg_wdata;
      end
    end
  end

  assign ctrl.squash = skip_pending_q;
  assign state.pc = pc_q;
  assign state.pc_plus1 = pc_plus1;
  assign state.sp = sp_q;
  assign state.intreg = intreg_q;
  assign state.stack_entries = stack_q;
  assign state.bp_addr = bp_addr_q;
  assign state.bp_enable = bp_enable_q;

endmodule

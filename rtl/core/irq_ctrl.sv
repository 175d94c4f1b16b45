// irq_ctrl: INTCON (IE3..IE0, IF3..IF0), INT_EN, the rising-edge detectors of
// the synchronized IRQ pins, the interrupt-due decision of the boundary and
// the RETFIE-outside-interrupt fault.
module irq_ctrl
  import overseer_pkg::*;
(
    input logic                              clk,
    input logic                              rst,
    input logic               [IrqCount-1:0] irq,    // synchronized in the top
          core_decode_if.unit                dec,
          core_ctrl_if.irq                   ctrl,
          core_state_if.irq                  state,
          core_wb_if.irq                     wb
);

  logic [IrqCount-1:0] irq_prev_q;
  logic [IrqCount-1:0] enable_q;  // IE3..IE0
  logic [IrqCount-1:0] flag_q;  // IF3..IF0
  // IF bits set by hardware since the slot began: at and after the last
  // boundary, host INTCON write or core reset (see the record's process)
  logic [IrqCount-1:0] set_in_slot_q;
  logic                int_en_q;

  logic [IrqCount-1:0] irq_rise;
  logic [IrqCount-1:0] flag_protected;
  logic                write_intcon;
  logic                debug_write_intcon;
  logic [IrqCount-1:0] enable_after;
  logic [IrqCount-1:0] flag_after;
  logic                int_en_after;

  assign irq_rise           = irq & ~irq_prev_q;
  // A flag set by hardware in the slot record or at the write edge ending Q4
  // survives the instruction's own INTCON write, whether or not it read INTCON.
  assign flag_protected     = set_in_slot_q | irq_rise;
  assign write_intcon       = ctrl.commit & wb.write_intcon;
  assign debug_write_intcon = ctrl.reg_write_en & (ctrl.reg_index == DbgRegIntcon);

  // A core reset does not re-arm the edge detectors.
  always_ff @(posedge clk) begin
    if (rst) begin
      irq_prev_q <= '0;
    end else begin
      irq_prev_q <= irq;
    end
  end

  // The slot record restarts with the set made at that edge at a boundary
  // (the edge may start the next slot's Q1) and at a host INTCON write (which
  // replaces IF). Otherwise it accumulates, halted clocks included, so that a
  // slot started by RUN or STEP keeps the sets made while halted and at the
  // edge ending the request clock. A core reset clears INTCON and the record;
  // an edge in its clock is lost.
  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      set_in_slot_q <= '0;
    end else if (ctrl.boundary || debug_write_intcon) begin
      set_in_slot_q <= irq_rise;
    end else begin
      set_in_slot_q <= set_in_slot_q | irq_rise;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      enable_q <= '0;
      flag_q   <= '0;
    end else if (write_intcon) begin
      enable_q <= wb.data[IntconIeLsb+:IrqCount];
      flag_q   <= wb.data[IntconIfLsb+:IrqCount] | flag_protected;
    end else if (debug_write_intcon) begin
      enable_q <= ctrl.reg_wdata[IntconIeLsb+:IrqCount];
      flag_q   <= ctrl.reg_wdata[IntconIfLsb+:IrqCount] | irq_rise;
    end else begin
      flag_q <= flag_q | irq_rise;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      int_en_q <= 1'b1;
    end else if (ctrl.commit) begin
      if (ctrl.irq_take) begin
        int_en_q <= 1'b0;
      end else if (dec.is_retfie) begin
        int_en_q <= 1'b1;
      end
    end else if (ctrl.reg_write_en && (ctrl.reg_index == DbgRegIntEn)) begin
      int_en_q <= ctrl.reg_wdata[0];
    end
  end

  // Due on the values after the instruction's own writes, with IF as it is in
  // Q4: a flag set at the edge ending Q4 counts at the next boundary.
  assign enable_after = wb.write_intcon ? wb.data[IntconIeLsb+:IrqCount] : enable_q;
  assign flag_after = wb.write_intcon ? (wb.data[IntconIfLsb+:IrqCount] | set_in_slot_q) : flag_q;
  assign int_en_after = int_en_q | dec.is_retfie;
  assign ctrl.irq_due = wb.gie_next & int_en_after & (|(enable_after & flag_after));
  assign ctrl.fault_retfie_outside = dec.is_retfie & int_en_q;

  assign state.intcon = {enable_q, flag_q};
  assign state.int_en = int_en_q;

endmodule

// irq_ctrl_checker: an IF bit set by hardware is never lost (not even to a
// same-instruction INTCON write), IF falls only by a write or a reset,
// INT_EN falls only at an entry, and an entry is taken only when due.
module irq_ctrl_checker
  import overseer_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic [IrqCount-1:0] irq,
    input logic                core_reset,
    input logic                commit,
    input logic                irq_take,
    input logic                irq_due,
    input logic                write_intcon,
    input logic [IrqCount-1:0] write_flags,
    input logic                debug_write_intcon,
    input logic [IrqCount-1:0] debug_write_flags,
    input logic                debug_write_int_en,
    input logic [IrqCount-1:0] flag,
    input logic                int_en
);

  // Edges before the write edge that belong to the slot: the one that starts
  // Q1 and the ones ending Q1..Q3 (a slot takes four clocks, see seq_core_checker).
  localparam int unsigned SlotEdgesBeforeWrite = 4;

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts once the reset has been seen at a clock edge.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
  end
  assign checks_off = rst || !armed;

  // The checker's own edge detector and a record of the rises at the last four
  // edges, kept apart from the unit's slot record: in the Q4 clock of a write
  // they are the rises since the boundary that started the slot.
  logic [IrqCount-1:0] irq_seen_q;
  logic [SlotEdgesBeforeWrite-1:0][IrqCount-1:0] rise_history_q;
  logic [IrqCount-1:0] rise_now;
  logic [IrqCount-1:0] rises_in_slot;

  assign rise_now = irq & ~irq_seen_q;

  always @(posedge clk) begin
    if (rst) begin
      irq_seen_q     <= '0;
      rise_history_q <= '0;
    end else begin
      irq_seen_q     <= irq;
      rise_history_q <= {rise_history_q[SlotEdgesBeforeWrite-2:0], rise_now};
    end
  end

  always_comb begin
    rises_in_slot = rise_now;
    for (int edge_index = 0; edge_index < SlotEdgesBeforeWrite; edge_index++) begin
      rises_in_slot = rises_in_slot | rise_history_q[edge_index];
    end
  end

  a_rise_sets_flag :
  assert property (@(posedge clk) disable iff (checks_off) !core_reset |=> ((flag & $past(
      rise_now
  )) == $past(
      rise_now
  )))
  else $error("irq_ctrl: a hardware edge did not set IF");

  a_write_keeps_hardware_set :
  assert property (@(posedge clk) disable iff (checks_off) write_intcon && !core_reset |=> (flag == $past(
      write_flags | rises_in_slot
  )))
  else
    $error(
        "irq_ctrl: IF after an INTCON write is not the written value ORed with the sets of the slot"
    );

  a_debug_write_keeps_hardware_set :
  assert property (@(posedge clk) disable iff (checks_off)
      debug_write_intcon && !core_reset |=> (flag == $past(
      debug_write_flags | rise_now
  )))
  else $error("irq_ctrl: IF after a debug INTCON write lost a same-clock hardware set");

  a_flag_falls_by_write :
  assert property (@(posedge clk) disable iff (checks_off)
      !write_intcon && !debug_write_intcon && !core_reset |=> (($past(
      flag
  ) & ~flag) == '0))
  else $error("irq_ctrl: IF fell without a write");

  a_int_en_falls_at_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      int_en && !irq_take && !debug_write_int_en |=> int_en)
  else $error("irq_ctrl: INT_EN fell without an interrupt entry");

  a_take_when_due :
  assert property (@(posedge clk) disable iff (checks_off) irq_take |-> irq_due && commit)
  else $error("irq_ctrl: interrupt entry without being due");

  a_entry_clears_int_en :
  assert property (@(posedge clk) disable iff (checks_off) irq_take && !core_reset |=> !int_en)
  else $error("irq_ctrl: INT_EN still set after an entry");

endmodule

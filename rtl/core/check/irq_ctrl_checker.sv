// irq_ctrl_checker: an IF bit set by hardware is never lost (not even to the
// INTCON write of its slot, halted clocks before a RUN or STEP included), IF
// falls only by a write or a reset, INT_EN falls only at an entry, and an
// entry is taken only when due.
module irq_ctrl_checker
  import overseer_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic [IrqCount-1:0] irq,
    input logic                core_reset,
    input logic                boundary,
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

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts once the reset has been seen at a clock edge.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
  end
  assign checks_off = rst || !armed;

  // The checker's own edge detector and its own record of the rises since the
  // last boundary edge or host INTCON write edge (that edge's rise included)
  // or since the core reset (exclusive), halted clocks included, kept apart
  // from the unit's slot record: in the clock of a slot's INTCON write it holds
  // the rises before the write edge that the write must keep.
  logic [IrqCount-1:0] irq_seen_q;
  logic [IrqCount-1:0] rises_since_start_q;
  logic [IrqCount-1:0] rise_now;

  assign rise_now = irq & ~irq_seen_q;

  always @(posedge clk) begin
    if (rst) begin
      irq_seen_q <= '0;
    end else begin
      irq_seen_q <= irq;
    end
  end

  always @(posedge clk) begin
    if (rst || core_reset) begin
      rises_since_start_q <= '0;
    end else if (boundary || debug_write_intcon) begin
      rises_since_start_q <= rise_now;
    end else begin
      rises_since_start_q <= rises_since_start_q | rise_now;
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
      write_flags | rises_since_start_q | rise_now
  )))
  else
    $error(
        "irq_ctrl: IF after an INTCON write is not the written value ORed with the sets since the slot began"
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

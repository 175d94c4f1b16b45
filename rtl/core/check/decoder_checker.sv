// decoder_checker: at most one ALU operation and one control kind, the
// undefined set exactly as specified, no access by an undefined code, and a
// NOP loaded into a squashed slot.
module decoder_checker
  import overseer_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic [InsnWidth-1:0] insn,
    input logic                 fetch_capture,
    input logic                 squash,
    input logic [         14:0] alu_ops,
    input logic [          5:0] control_kinds,
    input logic                 undefined,
    input logic                 reads_file,
    input logic                 dest_w,
    input logic                 dest_file,
    input logic [          2:0] flag_groups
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

  // The undefined codes written out from the specification's list.
  logic expected_undefined;
  assign expected_undefined =
      ((insn >= 14'h0001) && (insn <= 14'h0007))
   || ((insn >= 14'h000A) && (insn <= 14'h003F))
   || ((insn >= 14'h0060) && (insn <= 14'h007F))
   || ((insn >= 14'h3B00) && (insn <= 14'h3BFF));

  a_undefined_set :
  assert property (@(posedge clk) disable iff (checks_off) undefined == expected_undefined)
  else $error("decoder: undefined flag %0b for code %h", undefined, insn);

  a_one_alu_op :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(alu_ops))
  else $error("decoder: more than one ALU operation for %h", insn);

  a_one_control_kind :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0({control_kinds, undefined}))
  else $error("decoder: more than one control kind for %h", insn);

  a_one_flag_group :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(flag_groups))
  else $error("decoder: more than one flag group for %h", insn);

  a_one_destination :
  assert property (@(posedge clk) disable iff (checks_off) !(dest_w && dest_file))
  else $error("decoder: both W and f as destination for %h", insn);

  a_undefined_no_access :
  assert property (@(posedge clk) disable iff (checks_off)
      undefined |-> !reads_file && !dest_w && !dest_file && (alu_ops == '0))
  else $error("decoder: undefined code %h accesses state", insn);

  a_nop_no_effect :
  assert property (@(posedge clk) disable iff (checks_off)
      (insn == InsnNop) |-> !reads_file && !dest_w && !dest_file
      && (control_kinds == '0) && (flag_groups == '0))
  else $error("decoder: NOP has an effect");

  a_squash_loads_nop :
  assert property (@(posedge clk) disable iff (checks_off) fetch_capture && squash |=> (insn == InsnNop))
  else $error("decoder: squashed slot did not load a NOP");

endmodule

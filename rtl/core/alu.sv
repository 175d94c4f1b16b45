// alu: the combinational ALU of Q4. One shared adder for add, subtract,
// increment and decrement; the other operations on an OR bus selected by the
// one-hot decode. C and DC are not-borrow on subtraction.
module alu
  import overseer_pkg::*;
(
    core_decode_if.unit dec,
    core_alu_if.alu     alu_bus
);

  logic [DataWidth-1:0] operand_a;
  logic [DataWidth-1:0] operand_w;
  logic [DataWidth-1:0] adder_b;
  logic                 adder_carry_in;
  logic [  DataWidth:0] adder_sum;
  logic                 use_adder;
  logic [DataWidth-1:0] bit_mask;
  logic                 tested_bit;
  logic [DataWidth-1:0] result;

  assign operand_a = alu_bus.operand_a;
  assign operand_w = alu_bus.w;
  assign use_adder = dec.alu_add | dec.alu_sub | dec.alu_inc | dec.alu_dec;

  // A - W = A + ~W + 1, A + 1 = A + 0 + 1, A - 1 = A + 0xFF.
  always_comb begin
    adder_b = '0;
    if (dec.alu_add) begin
      adder_b = operand_w;
    end
    if (dec.alu_sub) begin
      adder_b = ~operand_w;
    end
    if (dec.alu_dec) begin
      adder_b = '1;
    end
  end
  assign adder_carry_in = dec.alu_sub | dec.alu_inc;
  assign adder_sum = {1'b0, operand_a} + {1'b0, adder_b} + {{DataWidth{1'b0}}, adder_carry_in};

  assign bit_mask = DataWidth'(1) << dec.bit_index;
  assign tested_bit = operand_a[dec.bit_index];

  assign result =
      ({DataWidth{use_adder}} & adder_sum[DataWidth-1:0])
    | ({DataWidth{dec.alu_and}} & (operand_a & operand_w))
    | ({DataWidth{dec.alu_ior}} & (operand_a | operand_w))
    | ({DataWidth{dec.alu_xor}} & (operand_a ^ operand_w))
    | ({DataWidth{dec.alu_com}} & ~operand_a)
    | ({DataWidth{dec.alu_rrf}} & {alu_bus.carry_in, operand_a[7:1]})
    | ({DataWidth{dec.alu_rlf}} & {operand_a[6:0], alu_bus.carry_in})
    | ({DataWidth{dec.alu_swap}} & {operand_a[3:0], operand_a[7:4]})
    | ({DataWidth{dec.alu_bcf}} & (operand_a & ~bit_mask))
    | ({DataWidth{dec.alu_bsf}} & (operand_a | bit_mask))
    | ({DataWidth{dec.alu_pass_a}} & operand_a)
    | ({DataWidth{dec.alu_pass_w}} & operand_w);

  assign alu_bus.result = result;
  assign alu_bus.carry =
      ((dec.alu_add | dec.alu_sub) & adder_sum[DataWidth])
    | (dec.alu_rrf & operand_a[0])
    | (dec.alu_rlf & operand_a[7]);
  // Carry into bit 4 of the shared adder: DC, not-borrow on subtraction.
  assign alu_bus.digit_carry = adder_sum[4] ^ operand_a[4] ^ adder_b[4];
  assign alu_bus.zero = (result == '0);
  assign alu_bus.negative = result[7];
  // Two's-complement overflow: both addends of one sign, the sum of the other.
  assign alu_bus.overflow = (operand_a[7] == adder_b[7]) && (adder_sum[7] != operand_a[7]);
  assign alu_bus.decimal_error = (result[7:4] > 4'd9) || (result[3:0] > 4'd9);
  assign alu_bus.skip =
      (dec.skip_on_zero & (result == '0))
    | (dec.skip_on_bit_clear & !tested_bit)
    | (dec.skip_on_bit_set & tested_bit);

endmodule

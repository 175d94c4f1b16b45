// alu_checker: the arithmetic results and flags against a plain restatement
// of the definitions, sampled in Q4 when the instruction writes them back.
module alu_checker
  import overseer_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       writeback,
    input logic       alu_add,
    input logic       alu_sub,
    input logic       alu_inc,
    input logic       alu_dec,
    input logic [7:0] operand_a,
    input logic [7:0] w,
    input logic [7:0] result,
    input logic       carry,
    input logic       digit_carry,
    input logic       zero,
    input logic       negative,
    input logic       overflow,
    input logic       decimal_error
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

  logic [8:0] add_full;
  logic [7:0] sub_result;
  logic       sub_no_borrow;
  logic       sub_low_no_borrow;
  logic       add_low_carry;

  assign add_full          = {1'b0, operand_a} + {1'b0, w};
  assign sub_result        = operand_a - w;
  assign sub_no_borrow     = (operand_a >= w);
  assign sub_low_no_borrow = (operand_a[3:0] >= w[3:0]);
  assign add_low_carry     = ({1'b0, operand_a[3:0]} + {1'b0, w[3:0]}) > 5'h0F;

  a_add :
  assert property (@(posedge clk) disable iff (checks_off) writeback && alu_add |->
      ({carry, result} == add_full) && (digit_carry == add_low_carry)
      && (overflow == ((operand_a[7] == w[7]) && (result[7] != operand_a[7]))))
  else $error("alu: ADD %h + %h wrong", operand_a, w);

  a_sub :
  assert property (@(posedge clk) disable iff (checks_off) writeback && alu_sub |->
      (result == sub_result) && (carry == sub_no_borrow) && (digit_carry == sub_low_no_borrow)
      && (overflow == ((operand_a[7] != w[7]) && (result[7] != operand_a[7]))))
  else $error("alu: SUB %h - %h wrong", operand_a, w);

  a_inc :
  assert property (@(posedge clk) disable iff (checks_off) writeback && alu_inc |->
      (result == operand_a + 8'h01))
  else $error("alu: INC wrong");

  a_dec :
  assert property (@(posedge clk) disable iff (checks_off) writeback && alu_dec |->
      (result == operand_a - 8'h01))
  else $error("alu: DEC wrong");

  a_result_flags :
  assert property (@(posedge clk) disable iff (checks_off) writeback |->
      (zero == (result == 8'h00)) && (negative == result[7])
      && (decimal_error == ((result[7:4] > 4'd9) || (result[3:0] > 4'd9))))
  else $error("alu: Z, N or DE does not match the result");

endmodule

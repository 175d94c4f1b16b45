// core_alu_if: operands into the combinational ALU and its result, flags and
// skip condition; the file operand comes from the register loaded at the end
// of Q3, the outputs are written back at the edge ending Q4.
interface core_alu_if;
  import overseer_pkg::*;

  logic [DataWidth-1:0] operand_a;  // file register or literal
  logic [DataWidth-1:0] w;
  logic                 carry_in;  // STATUS.C, for the rotates
  logic [DataWidth-1:0] result;
  logic                 carry;  // C, not-borrow on subtraction
  logic                 digit_carry;  // DC, not-borrow out of bit 3 on subtraction
  logic                 zero;
  logic                 negative;
  logic                 overflow;
  logic                 decimal_error;  // either nibble of the result above 9
  logic                 skip;  // the skip condition of the instruction holds

  modport alu(
      input operand_a,
      input w,
      input carry_in,
      output result,
      output carry,
      output digit_carry,
      output zero,
      output negative,
      output overflow,
      output decimal_error,
      output skip
  );
  modport user(
      output operand_a,
      output w,
      output carry_in,
      input result,
      input carry,
      input digit_carry,
      input zero,
      input negative,
      input overflow,
      input decimal_error,
      input skip
  );
endinterface

// core_decode_if: the decoded instruction register. One signal per ALU
// operation (an OR bus: no operation selected gives zero), the operand
// fields, the destination, the flag group and the control-flow kind.
interface core_decode_if;
  import overseer_pkg::*;

  // Operand fields
  logic [SfrSelectWidth-1:0] sfr_select;  // f[3:0]: the SFR in the SFR file (f[6:4] ignored)
  logic [   RamRowWidth-1:0] fetch_file_addr;  // f of the word entering IR at the end of Q2
  logic [     DataWidth-1:0] literal;  // k of the literal class
  logic [               2:0] bit_index;  // b of the bit class
  logic [       PcWidth-1:0] jump_target;  // k of CALL and GOTO
  logic [     BankWidth-1:0] bank_literal;  // k of MOVLB
  logic                      use_literal;  // ALU operand A is the literal, not the file register
  // ALU operation, at most one set
  logic                      alu_add;  // A + W
  logic                      alu_sub;  // A - W
  logic                      alu_inc;
  logic                      alu_dec;
  logic                      alu_and;
  logic                      alu_ior;
  logic                      alu_xor;
  logic                      alu_com;
  logic                      alu_rrf;
  logic                      alu_rlf;
  logic                      alu_swap;
  logic                      alu_bcf;
  logic                      alu_bsf;
  logic                      alu_pass_a;  // MOVF, MOVLW, RETLW
  logic                      alu_pass_w;  // MOVWF
  // STATUS flag group updated
  logic                      flags_arith;  // C DC Z N OV DE
  logic                      flags_zero;  // Z
  logic                      flags_carry;  // C
  // Operand access and destination
  logic                      reads_file;
  logic                      dest_w;
  logic                      dest_file;
  // Skip conditions
  logic                      skip_on_zero;  // DECFSZ, INCFSZ
  logic                      skip_on_bit_clear;  // BTFSC
  logic                      skip_on_bit_set;  // BTFSS
  // Control flow and special instructions
  logic                      is_call;
  logic                      is_goto;
  logic                      is_return;
  logic                      is_retlw;
  logic                      is_retfie;
  logic                      is_movlb;
  logic                      undefined;

  modport decoder(
      output sfr_select,
      output fetch_file_addr,
      output literal,
      output bit_index,
      output jump_target,
      output bank_literal,
      output use_literal,
      output alu_add,
      output alu_sub,
      output alu_inc,
      output alu_dec,
      output alu_and,
      output alu_ior,
      output alu_xor,
      output alu_com,
      output alu_rrf,
      output alu_rlf,
      output alu_swap,
      output alu_bcf,
      output alu_bsf,
      output alu_pass_a,
      output alu_pass_w,
      output flags_arith,
      output flags_zero,
      output flags_carry,
      output reads_file,
      output dest_w,
      output dest_file,
      output skip_on_zero,
      output skip_on_bit_clear,
      output skip_on_bit_set,
      output is_call,
      output is_goto,
      output is_return,
      output is_retlw,
      output is_retfie,
      output is_movlb,
      output undefined
  );
  modport unit(
      input sfr_select,
      input fetch_file_addr,
      input literal,
      input bit_index,
      input jump_target,
      input bank_literal,
      input use_literal,
      input alu_add,
      input alu_sub,
      input alu_inc,
      input alu_dec,
      input alu_and,
      input alu_ior,
      input alu_xor,
      input alu_com,
      input alu_rrf,
      input alu_rlf,
      input alu_swap,
      input alu_bcf,
      input alu_bsf,
      input alu_pass_a,
      input alu_pass_w,
      input flags_arith,
      input flags_zero,
      input flags_carry,
      input reads_file,
      input dest_w,
      input dest_file,
      input skip_on_zero,
      input skip_on_bit_clear,
      input skip_on_bit_set,
      input is_call,
      input is_goto,
      input is_return,
      input is_retlw,
      input is_retfie,
      input is_movlb,
      input undefined
  );
endinterface

// decoder: instruction register and decode of the instruction table of
// "PIC16FCORE Extended - a PIC16F microcontroller core in VHDL". The register
// loads ROM_DATA at the end of Q2, or a NOP in a squashed slot.
module decoder
  import overseer_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst,
    input logic                  [InsnWidth-1:0] fetch_word,
          core_ctrl_if.decoder                   ctrl,
          core_decode_if.decoder                 dec
);

  logic [InsnWidth-1:0] insn_q;
  logic [InsnWidth-1:0] insn_next;
  logic [          1:0] insn_class;
  logic [          3:0] byte_op;
  logic [          1:0] bit_op;
  logic                 dest_is_file;

  assign insn_next = ctrl.squash ? InsnNop : fetch_word;

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      insn_q <= InsnNop;
    end else if (ctrl.fetch_capture) begin
      insn_q <= insn_next;
    end
  end

  assign insn_class          = insn_q[13:12];
  assign byte_op             = insn_q[11:8];
  assign bit_op              = insn_q[11:10];
  assign dest_is_file        = insn_q[7];

  assign dec.sfr_select      = insn_q[SfrSelectWidth-1:0];
  // The register file forms the RAM address of Q3 from this at the end of Q2.
  assign dec.fetch_file_addr = insn_next[6:0];
  assign dec.literal         = insn_q[7:0];
  assign dec.bit_index       = insn_q[9:7];
  assign dec.jump_target     = insn_q[10:0];
  assign dec.bank_literal    = insn_q[BankWidth-1:0];
  assign dec.use_literal     = (insn_class == ClassLiteral);

  always_comb begin
    dec.alu_add           = 1'b0;
    dec.alu_sub           = 1'b0;
    dec.alu_inc           = 1'b0;
    dec.alu_dec           = 1'b0;
    dec.alu_and           = 1'b0;
    dec.alu_ior           = 1'b0;
    dec.alu_xor           = 1'b0;
    dec.alu_com           = 1'b0;
    dec.alu_rrf           = 1'b0;
    dec.alu_rlf           = 1'b0;
    dec.alu_swap          = 1'b0;
    dec.alu_bcf           = 1'b0;
    dec.alu_bsf           = 1'b0;
    dec.alu_pass_a        = 1'b0;
    dec.alu_pass_w        = 1'b0;
    dec.flags_arith       = 1'b0;
    dec.flags_zero        = 1'b0;
    dec.flags_carry       = 1'b0;
    dec.reads_file        = 1'b0;
    dec.dest_w            = 1'b0;
    dec.dest_file         = 1'b0;
    dec.skip_on_zero      = 1'b0;
    dec.skip_on_bit_clear = 1'b0;
    dec.skip_on_bit_set   = 1'b0;
    dec.is_call           = 1'b0;
    dec.is_goto           = 1'b0;
    dec.is_return         = 1'b0;
    dec.is_retlw          = 1'b0;
    dec.is_retfie         = 1'b0;
    dec.is_movlb          = 1'b0;
    dec.undefined         = 1'b0;
    unique case (insn_class)
      ClassByte: begin
        // Byte-oriented: 00 oooo d fffffff; d selects W (0) or f (1).
        dec.reads_file = 1'b1;
        dec.dest_w     = !dest_is_file;
        dec.dest_file  = dest_is_file;
        unique case (byte_op)
          ByteOpMisc: begin
            dec.reads_file = 1'b0;
            dec.dest_w     = 1'b0;
            dec.dest_file  = 1'b0;
            if ((insn_q & InsnMovwfMask) == InsnMovwfBase) begin
              dec.alu_pass_w = 1'b1;
              dec.dest_file  = 1'b1;
            end else if (insn_q == InsnReturn) begin
              dec.is_return = 1'b1;
            end else if (insn_q == InsnRetfie) begin
              dec.is_retfie = 1'b1;
            end else if ((insn_q & InsnMovlbMask) == InsnMovlbBase) begin
              dec.is_movlb = 1'b1;
            end else begin
              // NOP is exactly 0x0000; the rest of 0x0001..0x007F is undefined.
              dec.undefined = (insn_q != InsnNop);
            end
          end
          // CLRW / CLRF: no ALU source selected, the OR bus gives zero; no flag.
          ByteOpClr:   dec.reads_file = 1'b0;
          ByteOpSubwf: begin
            dec.alu_sub     = 1'b1;
            dec.flags_arith = 1'b1;
          end
          ByteOpDecf: begin
            dec.alu_dec    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpIorwf: begin
            dec.alu_ior    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpAndwf: begin
            dec.alu_and    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpXorwf: begin
            dec.alu_xor    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpAddwf: begin
            dec.alu_add     = 1'b1;
            dec.flags_arith = 1'b1;
          end
          ByteOpMovf: begin
            dec.alu_pass_a = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpComf: begin
            dec.alu_com    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpIncf: begin
            dec.alu_inc    = 1'b1;
            dec.flags_zero = 1'b1;
          end
          ByteOpDecfsz: begin
            dec.alu_dec      = 1'b1;
            dec.skip_on_zero = 1'b1;
          end
          ByteOpRrf: begin
            dec.alu_rrf     = 1'b1;
            dec.flags_carry = 1'b1;
          end
          ByteOpRlf: begin
            dec.alu_rlf     = 1'b1;
            dec.flags_carry = 1'b1;
          end
          ByteOpSwapf: dec.alu_swap = 1'b1;
          ByteOpIncfsz: begin
            dec.alu_inc      = 1'b1;
            dec.skip_on_zero = 1'b1;
          end
          default:     dec.undefined = 1'b1;
        endcase
      end
      ClassBit: begin
        // Bit-oriented: 01 oo bbb fffffff; BCF/BSF read, modify and write f.
        dec.reads_file = 1'b1;
        unique case (bit_op)
          BitOpBcf: begin
            dec.alu_bcf   = 1'b1;
            dec.dest_file = 1'b1;
          end
          BitOpBsf: begin
            dec.alu_bsf   = 1'b1;
            dec.dest_file = 1'b1;
          end
          BitOpBtfsc: dec.skip_on_bit_clear = 1'b1;
          BitOpBtfss: dec.skip_on_bit_set = 1'b1;
          default:    dec.undefined = 1'b1;
        endcase
      end
      ClassJump: begin
        dec.is_call = (insn_q[11] == JumpOpCall);
        dec.is_goto = (insn_q[11] == JumpOpGoto);
      end
      ClassLiteral: begin
        dec.dest_w = 1'b1;
        if (insn_q[11:10] == LitOpMovlw) begin
          dec.alu_pass_a = 1'b1;
        end else if (insn_q[11:10] == LitOpRetlw) begin
          dec.alu_pass_a = 1'b1;
          dec.is_retlw   = 1'b1;
        end else if (byte_op == LitOpIorlw) begin
          dec.alu_ior    = 1'b1;
          dec.flags_zero = 1'b1;
        end else if (byte_op == LitOpAndlw) begin
          dec.alu_and    = 1'b1;
          dec.flags_zero = 1'b1;
        end else if (byte_op == LitOpXorlw) begin
          dec.alu_xor    = 1'b1;
          dec.flags_zero = 1'b1;
        end else if (insn_q[11:9] == LitOpSublw) begin
          dec.alu_sub     = 1'b1;
          dec.flags_arith = 1'b1;
        end else if (insn_q[11:9] == LitOpAddlw) begin
          dec.alu_add     = 1'b1;
          dec.flags_arith = 1'b1;
        end else begin
          // LitOpUndefined: 11 1011 kkkk kkkk
          dec.dest_w    = 1'b0;
          dec.undefined = 1'b1;
        end
      end
      default: dec.undefined = 1'b1;
    endcase
  end

  assign ctrl.fault_undefined = dec.undefined;

endmodule

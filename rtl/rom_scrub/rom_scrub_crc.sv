// rom_scrub_crc: the running CRC-32 register C, one word (two bytes) per
// step, the one-shot self-test inversion, and the end stage that holds the
// completed register for the clock in which the results are formed.
module rom_scrub_crc
  import rom_scrub_pkg::*;
(
    input logic                clk,
    input logic                rst,
          rom_scrub_crc_if.crc link
);

  logic [    CrcWidth-1:0] crc_q;
  logic                    end_stage_q;
  logic                    selftest_q;
  logic [RomWordWidth-1:0] word_in;
  logic [    CrcWidth-1:0] crc_next_word;

  assign word_in = link.word ^ (selftest_q ? SelftestMask : '0);
  // High byte zero-extended: bits 15:14 of the two-byte image are 0.
  assign crc_next_word = crc32_step(crc_q, CrcInputWidth'(word_in));

  always_ff @(posedge clk) begin
    if (rst) begin
      crc_q       <= CrcInit;
      end_stage_q <= 1'b0;
      selftest_q  <= 1'b0;
    end else begin
      if (link.pass_abort) begin
        crc_q <= CrcInit;
      end else if (link.word_enter) begin
        crc_q <= crc_next_word;
      end else if (end_stage_q) begin
        // The result has been taken from C in this clock; the next pass
        // starts from the initial value.
        crc_q <= CrcInit;
      end
      end_stage_q <= link.pass_last;
      // A new arm in the clock of a word's entry is kept for the next word.
      selftest_q  <= link.selftest_arm || (selftest_q && !link.word_enter);
    end
  end

  assign link.selftest_armed = selftest_q;
  assign link.end_stage      = end_stage_q;
  assign link.final_crc      = crc_q ^ CrcFinalXor;

endmodule

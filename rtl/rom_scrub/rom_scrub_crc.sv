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
  logic                    crc_load;
  logic [    CrcWidth-1:0] crc_load_value;

  assign word_in = link.word ^ (selftest_q ? SelftestMask : '0);
  // High byte zero-extended: bits 15:14 of the two-byte image are 0.
  assign crc_next_word = crc32_step(crc_q, CrcInputWidth'(word_in));

  // C changes on an abort, on a word's entry, and after the end stage: the
  // result has been taken from C in that clock; the next pass starts from
  // the initial value. An abort wins over a word.
  assign crc_load = link.pass_abort || link.word_enter || end_stage_q;
  assign crc_load_value = (link.word_enter && !link.pass_abort) ? crc_next_word : CrcInit;

  // Reset in front of D: C is loaded on every change and in reset, so
  // synthesis maps it to an enable flop that the reset enables and loads
  // with the initial value. Written as a reset over the loads, it became a
  // plain flop on sky130hd (no flop with a synchronous reset), the hold a
  // path from Q, and the gate-level simulation kept a bit at X after reset.
  // Same function.
  always_ff @(posedge clk) begin
    if (rst || crc_load) begin
      crc_q <= rst ? CrcInit : crc_load_value;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      end_stage_q <= 1'b0;
      selftest_q  <= 1'b0;
    end else begin
      end_stage_q <= link.pass_last;
      // A new arm in the clock of a word's entry is kept for the next word.
      selftest_q  <= link.selftest_arm || (selftest_q && !link.word_enter);
    end
  end

  assign link.selftest_armed = selftest_q;
  assign link.end_stage      = end_stage_q;
  assign link.final_crc      = crc_q ^ CrcFinalXor;

endmodule

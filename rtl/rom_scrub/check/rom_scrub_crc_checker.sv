// rom_scrub_crc_checker: the CRC register starts every pass from its initial
// value, never takes a word in the end stage, and the self-test inverts only
// bit 0 of one word.
module rom_scrub_crc_checker
  import rom_scrub_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [    CrcWidth-1:0] crc_q,
    input logic                    end_stage_q,
    input logic                    selftest_q,
    input logic [RomWordWidth-1:0] word_in,
    input logic                    word_enter,
    input logic [RomWordWidth-1:0] word,
    input logic                    pass_last,
    input logic                    pass_abort,
    input logic                    selftest_arm
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_init_after_pass :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && (end_stage_q || pass_abort)
  ) |-> crc_q == CrcInit)
  else $error("rom_scrub_crc: CRC register not initial after a pass end or an abort");

  a_no_word_in_end_stage :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(end_stage_q && word_enter))
  else $error("rom_scrub_crc: a word entered during the end stage");

  a_end_stage_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) end_stage_q |-> $past(
      pass_last
  ) && !pass_last)
  else $error("rom_scrub_crc: end stage without a pass end");

  a_pass_last_enters :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    pass_last |-> word_enter && !pass_abort)
  else $error("rom_scrub_crc: pass end without its last word");

  a_selftest_mask :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    word_in == (selftest_q ? (word ^ SelftestMask) : word))
  else $error("rom_scrub_crc: CRC input differs from the word beyond the self-test bit");

  a_selftest_one_shot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && word_enter && !selftest_arm
  ) |-> !selftest_q)
  else $error("rom_scrub_crc: self-test inversion used for more than one word");

  a_selftest_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && selftest_q && !word_enter
  ) |-> selftest_q)
  else $error("rom_scrub_crc: self-test arm lost without a word");

  c_selftest_used :
  cover property (@(posedge clk) disable iff (rst) selftest_q && word_enter);

endmodule

// rom_scrub_slot_checker: the slot tracker follows Q1 (rom_re of a running
// core) through Q2..Q4; a stolen read is two selected clocks at one address
// with the read enable in the first; a word is sampled only from such a read;
// an edge in reset clears the tracker, so a read cut by the reset is not taken.
module rom_scrub_slot_checker
  import rom_scrub_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           rom_re,
    input logic                           core_running,
    input logic        [RomAddrWidth-1:0] mem_addr,
    input logic                           mem_re,
    input logic        [RomWordWidth-1:0] mem_data,
    input slot_phase_e                    phase_q,
    input logic                           select,
    input logic                           first_ok_q,
    input logic                           word_valid_q,
    input logic        [RomWordWidth-1:0] word_q,
    input logic                           read_want,
    input logic        [RomAddrWidth-1:0] read_addr
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_q2_after_q1 :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && phase_q == SlotQ2 |-> $past(
      rom_re && core_running
  ))
  else $error("rom_scrub_slot: Q2 without a Q1 before it");

  a_q3_after_q2 :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) phase_q == SlotQ3 |-> $past(
      phase_q == SlotQ2 && core_running && !rom_re
  ))
  else $error("rom_scrub_slot: Q3 not after a running Q2");

  a_q4_after_q3 :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) phase_q == SlotQ4 |-> $past(
      phase_q == SlotQ3 && core_running && !rom_re
  ))
  else $error("rom_scrub_slot: Q4 not after a running Q3");

  a_tracker_drops :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && !core_running
  ) |-> phase_q == SlotNone)
  else $error("rom_scrub_slot: tracker kept a phase after core_running fell");

  a_select_phase :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    select |-> phase_q == SlotQ3 || phase_q == SlotQ4)
  else $error("rom_scrub_slot: select outside Q3 and Q4");

  a_read_enable_first :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    select |-> mem_re == (phase_q == SlotQ3) && mem_addr == read_addr)
  else $error("rom_scrub_slot: stolen read not a fetch's two-clock shape");

  a_first_needs_pass :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    select && phase_q == SlotQ3 |-> read_want)
  else $error("rom_scrub_slot: read started without a pass in RUN");

  a_second_needs_first :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    select && phase_q == SlotQ4 |-> first_ok_q && $past(
      select && phase_q == SlotQ3
  ) && mem_addr == $past(
      mem_addr
  ))
  else $error("rom_scrub_slot: second clock of a read without its first at that address");

  a_word_from_clean_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) word_valid_q |-> $past(
      select && phase_q == SlotQ4
  ) && word_q == $past(
      mem_data
  ))
  else $error("rom_scrub_slot: word sampled without a clean read");

  a_word_on_clean_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && select && phase_q == SlotQ4
  ) |-> word_valid_q)
  else $error("rom_scrub_slot: clean read not sampled");

  // The reset is no term of the select: the first edge in reset clears T and
  // FIRST_OK, and the word of a read in the clock in which rst_n fell is not
  // sampled, whichever of its two clocks that was.
  a_reset_edge_clears :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      rst
  ) |-> phase_q == SlotNone && !first_ok_q && !word_valid_q && !select)
  else $error("rom_scrub_slot: tracker, first clock or word kept across an edge in reset");

  c_cut :
  cover property (@(posedge clk) disable iff (rst) select && phase_q == SlotQ3 ##1 !select);
  c_not_started :
  cover property (@(posedge clk) disable iff (rst) phase_q == SlotQ3 && read_want && !select);
  c_clean :
  cover property (@(posedge clk) disable iff (rst) word_valid_q);
  // rst_n fell in the first or the second clock of a stolen read.
  c_reset_in_first_clock :
  cover property (@(posedge clk) disable iff (!reset_seen)
    select && phase_q == SlotQ3 && rst && !$past(
      rst
  ));
  c_reset_in_second_clock :
  cover property (@(posedge clk) disable iff (!reset_seen)
    select && phase_q == SlotQ4 && rst && !$past(
      rst
  ));

endmodule

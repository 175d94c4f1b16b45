// rom_scrub_pass_checker: the pass state: the address stays within the pass
// and moves only by a word's entry or a start; a pass starts only on a valid
// range, at START; the gap counter is never 0 in a gap; words only in RUN.
module rom_scrub_pass_checker
  import rom_scrub_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           rom_we,
    input pass_state_e                    state_q,
    input logic        [RomAddrWidth-1:0] addr_q,
    input logic        [RomAddrWidth-1:0] last_q,
    input logic        [    GapWidth-1:0] gap_count_q,
    input logic                           word_valid,
    input logic                           word_enter,
    input logic                           pass_last,
    input logic        [RomAddrWidth-1:0] start_addr,
    input logic        [RomAddrWidth-1:0] end_addr,
    input logic                           range_err
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // The state and restart events of the previous clock, for the start rule.
  pass_state_e past_state;
  logic        past_restart;
  logic        started;
  always @(posedge clk) begin
    past_state   <= state_q;
    past_restart <= rom_we || pass_last;
  end
  assign started = (state_q == PassRun) && ((past_state != PassRun) || past_restart);

  a_state_legal :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    state_q == PassIdle || state_q == PassRun || state_q == PassGap)
  else $error("rom_scrub_pass: illegal state");

  a_addr_in_pass :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    state_q == PassRun |-> addr_q <= last_q)
  else $error("rom_scrub_pass: address beyond the pass's last word");

  a_gap_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    state_q == PassGap |-> gap_count_q != '0)
  else $error("rom_scrub_pass: gap counter 0 in a gap");

  a_word_in_run :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    word_valid |-> state_q == PassRun)
  else $error("rom_scrub_pass: word outside a pass");

  a_start_at_start :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && started |-> addr_q == $past(
      start_addr
  ) && last_q == $past(
      end_addr
  ) && !$past(
      range_err
  ))
  else $error("rom_scrub_pass: pass started away from START or on a bad range");

  a_advance :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && word_enter && !pass_last
  ) |-> state_q == PassRun && addr_q == $past(
      addr_q
  ) + 1'b1)
  else $error("rom_scrub_pass: address did not advance by one");

  a_addr_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && state_q == PassRun && !word_enter && !rom_we
  ) |-> state_q == PassRun && addr_q == $past(
      addr_q
  ) && last_q == $past(
      last_q
  ))
  else $error("rom_scrub_pass: pass changed without a word or a load");

  a_restart_on_load :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && state_q == PassRun && rom_we
  ) |-> (state_q == PassRun) != $past(
      range_err
  ))
  else $error("rom_scrub_pass: a load did not restart the pass");

  c_gap :
  cover property (@(posedge clk) disable iff (rst) state_q == PassGap);
  c_restart_gap0 :
  cover property (@(posedge clk) disable iff (rst) pass_last ##1 state_q == PassRun);
  c_range_refused :
  cover property (@(posedge clk) disable iff (rst) state_q == PassIdle && range_err);

endmodule

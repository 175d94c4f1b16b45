// overseer_wdt_checker: the crossings seen from the top. Each two-flop
// synchronizer output is its input two edges of its own clock earlier, and
// the watchdog domain acts only on a word that the register domain sent.
// Nothing is checked before the first edge in reset.
module overseer_wdt_checker
  import wdt_pkg::*;
(
    input logic       clk,
    input logic       cross_rst,
    input logic       wdt_clk,
    input logic       wdt_rst,
    input logic       wdt_cross_rst,
    input logic       bad_key_clk,
    input logic       bad_key_wdt,
    input logic       enable_strap,
    input logic       strap_wdt,
    input logic       core_halted,
    input logic       halted_wdt,
    input logic       event_valid_clk,
    input wdt_event_t event_word_clk,
    input logic       event_valid_wdt,
    input wdt_event_t event_word_wdt,
    input logic       rst,
    input logic       strap_clk,
    input logic       clock_toggle,
    input logic       toggle_sync
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit clk_started;
  check_start u_clk_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(clk_started)
  );
  bit wdt_started;
  check_start u_wdt_check_start (
      .clk    (wdt_clk),
      .rst    (wdt_rst),
      .started(wdt_started)
  );

  wdt_event_t last_sent;  // the word of the last event the register domain sent

  always_ff @(posedge clk) begin
    if (cross_rst) begin
      last_sent <= '0;
    end else if (event_valid_clk) begin
      last_sent <= event_word_clk;
    end
  end

  a_bad_key_crossing :
  assert property (@(posedge wdt_clk) disable iff (wdt_cross_rst || !wdt_started)
    ##2 bad_key_wdt == $past(
      bad_key_clk, 2
  ))
  else $error("overseer_wdt: bad-key flag not through its two-flop synchronizer");

  a_strap_crossing :
  assert property (@(posedge wdt_clk) disable iff (wdt_rst || !wdt_started) ##2 strap_wdt == $past(
      enable_strap, 2
  ))
  else $error("overseer_wdt: strap not through its two-flop synchronizer");

  a_halted_crossing :
  assert property (@(posedge wdt_clk) disable iff (wdt_rst || !wdt_started) ##2 halted_wdt == $past(
      core_halted, 2
  ))
  else $error("overseer_wdt: core_halted not through its two-flop synchronizer");

  a_event_was_sent :
  assert property (@(posedge wdt_clk) disable iff (wdt_cross_rst || cross_rst || !wdt_started || !clk_started)
    event_valid_wdt |-> event_word_wdt == last_sent)
  else $error("overseer_wdt: watchdog domain received a word that was not sent");

  a_strap_clk_crossing :
  assert property (@(posedge clk) disable iff (rst || !clk_started) ##2 strap_clk == $past(
      enable_strap, 2
  ))
  else $error("overseer_wdt: strap not through its two-flop synchronizer into clk");

  a_toggle_crossing :
  assert property (@(posedge clk) disable iff (rst || !clk_started) ##2 toggle_sync == $past(
      clock_toggle, 2
  ))
  else $error("overseer_wdt: clock toggle not through its two-flop synchronizer");

  a_toggle_flips :
  assert property (@(posedge wdt_clk) disable iff (wdt_rst || !wdt_started)
    ##1 !wdt_rst |-> clock_toggle != $past(
      clock_toggle
  ))
  else $error("overseer_wdt: clock toggle missed a wdt_clk edge");

  c_event_received :
  cover property (@(posedge wdt_clk) disable iff (wdt_cross_rst) event_valid_wdt);

endmodule

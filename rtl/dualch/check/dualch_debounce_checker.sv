// dualch_debounce_checker: a change is accepted exactly when it is due
// (enabled, input differs, DEBOUNCE tick clocks reached), the count stays at
// or below 254 and moves only at a tick, and the level moves only by an
// acceptance or while the pair is disabled. A clock edge before reset is
// never checked.
module dualch_debounce_checker
  import dualch_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic                     tick,
    input logic                     sync_in,
    input logic                     enabled,
    input logic [DebounceWidth-1:0] debounce_ticks,
    input logic                     level_q,
    input logic [DebounceWidth-1:0] count_q,
    input logic                     accept
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  logic due;

  assign due = enabled && (sync_in != level_q)
      && ((debounce_ticks == '0) || (tick && ((32'(count_q) + 1) >= 32'(debounce_ticks))));

  a_accept_when_due :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) accept == due)
  else $error("dualch_debounce: a change accepted that was not due, or one missed");

  a_count_range :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) count_q <= 8'd254)
  else $error("dualch_debounce: tick count out of range");

  a_count_steps_on_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    enabled && (sync_in != level_q) && !accept |=> count_q == $past(
      count_q
  ) + 8'($past(
      tick
  )))
  else $error("dualch_debounce: tick count moved without a tick, or missed one");

  a_count_cleared :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !enabled || (sync_in == level_q) || accept |=> count_q == '0)
  else $error("dualch_debounce: tick count not cleared at a stable input or an acceptance");

  a_level_moves_by_accept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !accept && enabled |=> level_q == $past(
      level_q
  ))
  else $error("dualch_debounce: level changed without an acceptance");

  a_level_takes_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    accept || !enabled |=> level_q == $past(
      sync_in
  ))
  else $error("dualch_debounce: an accepted or disabled level did not take the input");

  c_accept_rising :
  cover property (@(posedge clk) disable iff (rst) accept && sync_in && (debounce_ticks != '0));
  c_accept_falling :
  cover property (@(posedge clk) disable iff (rst) accept && !sync_in && (debounce_ticks != '0));
  c_bounce_rejected :
  cover property (@(posedge clk) disable iff (rst)
    enabled && (count_q != '0) ##1 (sync_in == level_q));

endmodule

// dualch_timebase_checker: the prescaler is 0 in a tick clock, reloads
// PRESCALE at each tick and counts down by one otherwise.
// A clock edge before reset is never checked.
module dualch_timebase_checker
  import dualch_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic [PrescaleWidth-1:0] prescale,
    input logic [PrescaleWidth-1:0] prescale_count_q,
    input logic                     tick
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_tick_at_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tick == (prescale_count_q == '0))
  else $error("dualch_timebase: tick is not the prescaler at 0");

  a_prescale_reload :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tick |=> prescale_count_q == $past(
      prescale
  ))
  else $error("dualch_timebase: prescaler not reloaded with PRESCALE at a tick");

  a_prescale_count_down :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    !tick |=> prescale_count_q == $past(
      prescale_count_q
  ) - 1'b1)
  else $error("dualch_timebase: prescaler skipped a count");

  c_tick_prescaled :
  cover property (@(posedge clk) disable iff (rst) tick && (prescale != '0));
  c_tick_every_clock :
  cover property (@(posedge clk) disable iff (rst) tick ##1 tick);

endmodule

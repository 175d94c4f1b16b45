// icap_timebase_checker: the prescaler reloads PRESCALE at each tick and
// counts down otherwise; TIME counts exactly one per tick, or takes TIME_SET
// at a debug load.
// A clock edge at time 0, before reset is applied, is never checked.
module icap_timebase_checker
  import icap_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic [PrescaleWidth-1:0] prescale,
    input logic [PrescaleWidth-1:0] prescale_count_q,
    input logic                     tick,
    input logic                     time_load,
    input logic [    TimeWidth-1:0] time_set,
    input logic [    TimeWidth-1:0] time_q
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_time_counts_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && !$past(
      time_load
  ) |-> time_q == TimeWidth'($past(
      time_q
  ) + TimeWidth'($past(
      tick
  ))))
  else $error("icap_timebase: TIME did not count exactly the ticks");

  a_time_load :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && $past(
      time_load
  ) |-> time_q == $past(
      time_set
  ))
  else $error("icap_timebase: TIME did not take TIME_SET at a load");

  a_prescale_reload :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && $past(
      tick
  ) |-> prescale_count_q == $past(
      prescale
  ))
  else $error("icap_timebase: prescaler not reloaded with PRESCALE at a tick");

  a_prescale_count_down :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && !$past(
      tick
  ) |-> prescale_count_q == $past(
      prescale_count_q
  ) - 1'b1)
  else $error("icap_timebase: prescaler skipped a count");

  c_time_wrap :
  cover property (@(posedge clk) disable iff (rst) tick && !time_load && (&time_q));
  c_time_low_wrap :
  cover property (@(posedge clk) disable iff (rst) tick && (&time_q[CaptureWidth-1:0]));
  c_time_load_on_tick :
  cover property (@(posedge clk) disable iff (rst) tick && time_load);

endmodule

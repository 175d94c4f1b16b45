// icap_timebase_checker: the prescaler reloads PRESCALE at each tick and
// counts down otherwise; TIME counts exactly one per tick.
// A clock edge at time 0, before reset is applied, is never checked.
module icap_timebase_checker
  import icap_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic [PrescaleWidth-1:0] prescale,
    input logic [PrescaleWidth-1:0] prescale_count_q,
    input logic                     tick,
    input logic [    TimeWidth-1:0] time_q
);

  a_time_counts_ticks :
  assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
      !rst
  ) |-> time_q == TimeWidth'($past(
      time_q
  ) + TimeWidth'($past(
      tick
  ))))
  else $error("icap_timebase: TIME did not count exactly the ticks");

  a_prescale_reload :
  assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
      !rst
  ) && $past(
      tick
  ) |-> prescale_count_q == $past(
      prescale
  ))
  else $error("icap_timebase: prescaler not reloaded with PRESCALE at a tick");

  a_prescale_count_down :
  assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
      !rst
  ) && !$past(
      tick
  ) |-> prescale_count_q == $past(
      prescale_count_q
  ) - 1'b1)
  else $error("icap_timebase: prescaler skipped a count");

  c_time_wrap :
  cover property (@(posedge clk) disable iff (rst) tick && (&time_q));

endmodule

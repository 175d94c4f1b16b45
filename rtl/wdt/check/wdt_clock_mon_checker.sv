// wdt_clock_mon_checker: the clock monitor's trip rule. A window ends after
// MW' clocks, its count is the number of toggle changes in it, and a window
// outside the band, and only such a window, is flagged; nothing is flagged
// while the monitor is off. Nothing is checked before the first edge in
// reset.
module wdt_clock_mon_checker
  import wdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           on,
    input wdt_mon_config_t                settings,
    input logic                           toggle_sync,
    input logic            [MonWidth-1:0] timer_q,
    input logic            [MonWidth-1:0] count_q,
    input logic            [MonWidth-1:0] last_count_q,
    input logic                           clock_fault
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  logic              window_end;
  logic [MonWidth:0] window_edges;
  logic              outside_band;
  logic [MonWidth:0] elapsed;
  logic [MonWidth:0] edges_before;

  wdt_clock_mon_ref u_ref (
      .clk         (clk),
      .rst         (rst),
      .on          (on),
      .window      (settings.window),
      .min_count   (settings.min_count),
      .max_count   (settings.max_count),
      .toggle_sync (toggle_sync),
      .window_end  (window_end),
      .window_edges(window_edges),
      .outside_band(outside_band),
      .elapsed     (elapsed),
      .edges_before(edges_before)
  );

  a_trip_rule :
  assert property (@(posedge clk) disable iff (rst || !started) clock_fault == outside_band)
  else $error("wdt_clock_mon: window verdict differs from the band rule");

  a_window_state :
  assert property (@(posedge clk) disable iff (rst || !started)
    ({1'b0, timer_q} == elapsed) && ({1'b0, count_q} == edges_before) && (count_q <= timer_q))
  else $error("wdt_clock_mon: window timer or count differs from the restated window");

  a_last_count :
  assert property (@(posedge clk) disable iff (rst || !started)
    window_end |=> {1'b0, last_count_q} == $past(
      window_edges
  ))
  else $error("wdt_clock_mon: MON_COUNT is not the count of the last window");

  a_off_quiet :
  assert property (@(posedge clk) disable iff (rst || !started)
    !on |-> !clock_fault && (timer_q == '0) && (count_q == '0))
  else $error("wdt_clock_mon: counting or flagging while off");

  c_window_end :
  cover property (@(posedge clk) disable iff (rst) window_end && !clock_fault);
  c_clock_fault_low :
  cover property (@(posedge clk) disable iff (rst)
    clock_fault && (window_edges < {1'b0, settings.min_count}));
  c_clock_fault_high :
  cover property (@(posedge clk) disable iff (rst)
    clock_fault && (window_edges > {1'b0, settings.max_count}));

endmodule

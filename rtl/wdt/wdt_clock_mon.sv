// wdt_clock_mon: the clock monitor of overseer_wdt, in clk. Counts changes of
// the synchronized wdt_clk toggle over a window of clk clocks and flags a
// window whose count is outside the band [MIN, MAX].
module wdt_clock_mon
  import wdt_pkg::*;
(
    input logic          clk,
    input logic          rst,
    input logic          toggle_sync,  // the wdt_clk toggle after its sync_2ff
          wdt_mon_if.mon link
);

  logic                toggle_prev_q;
  logic [MonWidth-1:0] timer_q;
  logic [MonWidth-1:0] count_q;
  logic [MonWidth-1:0] last_count_q;

  logic                toggle_edge;
  logic [MonWidth-1:0] window_clocks;
  logic                last_clock;
  logic [  MonWidth:0] window_count;

  // Each change of the synchronized toggle is one wdt_clk edge.
  assign toggle_edge = toggle_sync ^ toggle_prev_q;
  // A window of 0 clocks is taken as 1 clock.
  assign window_clocks = (link.settings.window == '0) ? MonWidth'(1) : link.settings.window;
  assign last_clock = link.on && (timer_q >= window_clocks - MonWidth'(1));
  assign window_count = {1'b0, count_q} + {{MonWidth{1'b0}}, toggle_edge};
  assign link.clock_fault = last_clock && ((window_count < {1'b0, link.settings.min_count})
      || (window_count > {1'b0, link.settings.max_count}));

  always_ff @(posedge clk) begin
    if (rst) begin
      toggle_prev_q <= 1'b0;
      timer_q       <= '0;
      count_q       <= '0;
      last_count_q  <= '0;
    end else begin
      toggle_prev_q <= toggle_sync;
      if (!link.on || last_clock) begin
        timer_q <= '0;
        count_q <= '0;
      end else begin
        timer_q <= timer_q + MonWidth'(1);
        // No overflow: the count grows at most one a clock, as the timer does.
        count_q <= window_count[MonWidth-1:0];
      end
      if (last_clock) begin
        last_count_q <= window_count[MonWidth-1:0];
      end
    end
  end

  assign link.last_count = last_count_q;

endmodule

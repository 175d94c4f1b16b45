// wdt_clock_mon_props: the clock monitor's trip rule as immediate assertions
// for SymbiYosys, bound into wdt_clock_mon. The window and its count are
// restated by wdt_clock_mon_ref from the specification: a window outside the
// band, and only such a window, is flagged; the window's state follows the
// restated one; nothing is flagged while off.
module wdt_clock_mon_props
  import wdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           on,
    input wdt_mon_config_t                settings,
    input logic                           toggle_sync,
    input logic                           toggle_prev_q,
    input logic            [MonWidth-1:0] timer_q,
    input logic            [MonWidth-1:0] count_q,
    input logic            [MonWidth-1:0] last_count_q,
    input logic                           clock_fault
);

  logic              past_valid = 1'b0;
  logic              past_rst;
  logic              past_window_end;
  logic [MonWidth:0] past_window_edges;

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

  always_ff @(posedge clk) begin
    past_valid        <= 1'b1;
    past_rst          <= rst;
    past_window_end   <= window_end;
    past_window_edges <= window_edges;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_trip_rule : assert (clock_fault == outside_band);
      a_window_state :
      assert (({1'b0, timer_q} == elapsed) && ({1'b0, count_q} == edges_before)
          && (count_q <= timer_q) && (toggle_prev_q == u_ref.toggle_seen));
      a_off_quiet : assert (on || (!clock_fault && (timer_q == '0) && (count_q == '0)));
      a_last_count : assert (!past_window_end || ({1'b0, last_count_q} == past_window_edges));
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !rst) begin
      c_fault_low : cover (clock_fault && (window_edges < {1'b0, settings.min_count}));
      c_fault_high : cover (clock_fault && (window_edges > {1'b0, settings.max_count}));
      c_window_pass : cover (window_end && !clock_fault && (window_edges > 1));
    end
  end

endmodule

// wdt_clock_mon_ref: the clock monitor's window and count restated from the
// specification, for the checker and the formal proof: clocks and toggle
// changes since the window started, and whether this clock ends a window
// whose count is outside the band.
module wdt_clock_mon_ref
  import wdt_pkg::*;
(
    input  logic                clk,
    input  logic                rst,
    input  logic                on,
    input  logic [MonWidth-1:0] window,
    input  logic [MonWidth-1:0] min_count,
    input  logic [MonWidth-1:0] max_count,
    input  logic                toggle_sync,
    output logic                window_end,    // the window's last clock
    output logic [  MonWidth:0] window_edges,  // n: edges of the window, this clock included
    output logic                outside_band,  // n outside [MIN, MAX] at a window end
    output logic [  MonWidth:0] elapsed,       // clocks of the window before this one
    output logic [  MonWidth:0] edges_before   // edges of the window before this clock
);

  logic toggle_seen;  // the synchronized toggle as the window last saw it
  logic edge_now;
  logic [MonWidth:0] length;  // MW' = max(MW, 1)

  assign length = (window == '0) ? (MonWidth + 1)'(1) : {1'b0, window};
  assign edge_now = toggle_sync != toggle_seen;
  assign window_end = on && (elapsed + (MonWidth + 1)'(1) >= length);
  assign window_edges = edges_before + (MonWidth + 1)'(edge_now);
  assign outside_band = window_end && ((window_edges < {1'b0, min_count})
      || (window_edges > {1'b0, max_count}));

  always_ff @(posedge clk) begin
    if (rst) begin
      toggle_seen  <= 1'b0;
      elapsed      <= '0;
      edges_before <= '0;
    end else begin
      toggle_seen <= toggle_sync;
      if (on && !window_end) begin
        elapsed      <= elapsed + (MonWidth + 1)'(1);
        edges_before <= window_edges;
      end else begin
        elapsed      <= '0;
        edges_before <= '0;
      end
    end
  end

endmodule

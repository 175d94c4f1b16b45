// edge_only_checker: a signal that users outside its reset take at clock edges
// changes only in the time step of a rising edge of its clock, never when a
// reset or another input moves between two edges. Simulation only: a change
// between edges has no clocked form, so each change is compared with the time
// of the last edge.
module edge_only_checker #(
    parameter int unsigned WIDTH = 1,
    parameter string       NAME  = "signal"
) (
    input logic             clk,
    input logic             enable,
    input logic [WIDTH-1:0] watched
);

  // Taken in the active region of the edge, before the flops' nonblocking
  // updates, so every change at an edge sees it.
  realtime edge_time;
  initial edge_time = 0.0;
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) edge_time = $realtime;
  /* verilator lint_on BLKSEQ */

  always @(watched) begin
    if (enable) begin
      a_only_at_edge :
      assert ($realtime == edge_time)
      else $error("%s changed at %0t, not at a clock edge (last %0t)", NAME, $realtime, edge_time);
    end
  end

endmodule

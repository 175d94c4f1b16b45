// reset_sync_checker: one reset_sync's output against the timing of its reset
// pin term. Every flop of a domain takes its reset at one edge only if the
// reset changes only at edges of the domain's clock. Simulation only: zero
// delay, no metastability, so a pin edge never lies in an edge's window.
module reset_sync_checker #(
    parameter bit    ASSERT_AT_ONCE = 1'b0,
    parameter string NAME           = "reset_sync"
) (
    input logic clk,
    input logic rst_n_async,
    input logic rst
);

  // The specification's timing, with E1 the first edge after a fall and R1
  // the first after a rise: rst = 1 from E1 and at every edge until the
  // release, 0 from R2. A shorter pulse than a period is missed only when
  // E1's window catches its fall, never here. So rst after an edge is 1
  // exactly when the pin was low at that edge's previous edge or at any time
  // between the two. With ASSERT_AT_ONCE rst is also 1 from the moment the
  // pin is low until the next edge.
  bit          low_since_edge;
  bit          expected;
  // A fall at the very instant of an edge lies in its window: rst may assert
  // at that edge or the next, so the clock after it is not checked.
  bit          fall_at_edge;
  int unsigned edges;
  realtime     edge_time;
  realtime     fall_time;
  initial begin
    low_since_edge = 1'b0;
    expected       = 1'b0;
    fall_at_edge   = 1'b0;
    edges          = 0;
    edge_time      = -1.0;
    fall_time      = -1.0;
  end

  // Blocking, in the active region of the edge: before the flops' nonblocking
  // updates, so these see the pin as the flops do at that edge. The pin is
  // sampled at the edge to know its level there, not as a synchronous input.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off SYNCASYNCNET */
  always @(negedge rst_n_async) begin
    low_since_edge = 1'b1;
    fall_time      = $realtime;
    if (fall_time == edge_time) fall_at_edge = 1'b1;
  end

  always @(posedge clk) begin
    edge_time      = $realtime;
    expected       = low_since_edge;
    fall_at_edge   = (fall_time == edge_time);
    low_since_edge = !rst_n_async;
    if (edges < 2) edges = edges + 1;
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on BLKSEQ */

  // Two edges seen: the pin's level over a whole clock is known (a pin low
  // from time 0 has no fall).
  logic checking;
  assign checking = (edges >= 2) && !fall_at_edge;

  always_comb begin
    if (checking) begin
      a_rst_timing :
      assert final (rst == (expected || (ASSERT_AT_ONCE && low_since_edge)))
      else
        $error(
            "%s: rst = %0b at %0t, the pin's timing gives %0b (last edge %0t)",
            NAME,
            rst,
            $realtime,
            expected || (ASSERT_AT_ONCE && low_since_edge),
            edge_time
        );
    end
  end

  // Without ASSERT_AT_ONCE the reset is a flop of clk: it changes only at a
  // rising edge, never when only the pin moves, so no flop of the domain can
  // take it at one edge and its neighbour at the next.
  if (!ASSERT_AT_ONCE) begin : g_at_edges
    edge_only_checker #(
        .WIDTH(1),
        .NAME ({NAME, ": rst"})
    ) u_rst_only_at_edge (
        .clk    (clk),
        .enable (edges >= 1),
        .watched(rst)
    );
  end

endmodule

// reset_sync: conditions an asynchronous reset pin into the synchronous,
// active-high reset of one clock domain. The reset is itself a flop of the
// domain's clock, so every flop of the domain takes it at one edge.
module reset_sync #(
    parameter bit ASSERT_AT_ONCE = 1'b0  // also assert without a clock
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst
);

  (* async_reg = "true" *)logic release_meta;
  (* async_reg = "true" *)logic rst_q;

  // The only asynchronous reset in the design: the pin clears this flop at
  // once, so a pulse of any width is held until the edge after it ends.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_meta <= 1'b0;
    end else begin
      release_meta <= 1'b1;
    end
  end

  // No reset of its own: it changes only at edges, so the reset reaches the
  // next state of the domain's flops on timed paths and a register group is
  // reset whole. A fall in an edge's window has a clock to resolve here.
  always_ff @(posedge clk) begin
    rst_q <= ~release_meta;
  end

  if (ASSERT_AT_ONCE) begin : g_at_once
    // For a user that must see the reset no later than any other copy of
    // the pin: no flop, or one flop that is given a clock to resolve.
    assign rst = rst_q || !release_meta;
  end else begin : g_at_edges
    assign rst = rst_q;
  end

endmodule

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
  (* async_reg = "true" *)logic release_sync;
  (* async_reg = "true" *)logic rst_q;

  // The only asynchronous reset in the design: the pin clears these flops at
  // once, so a pulse is held until the edge after it ends.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_meta <= 1'b0;
    end else begin
      release_meta <= 1'b1;
    end
  end

  // Used only with ASSERT_AT_ONCE: one flop, so the output cannot glitch.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_sync <= 1'b0;
    end else begin
      release_sync <= release_meta;
    end
  end

  // No reset of its own: it changes only at edges, so the reset reaches the
  // next state of the domain's flops on timed paths and a register group is
  // reset whole. A fall in an edge's window has a clock to resolve here.
  always_ff @(posedge clk) begin
    rst_q <= ~release_meta;
  end

  // At once: for a user that must see the reset no later than any other copy
  // of the pin, and takes it as an asynchronous input.
  assign rst = ASSERT_AT_ONCE ? ~release_sync : rst_q;

endmodule

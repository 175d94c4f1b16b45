// reset_sync: asynchronous-assert, synchronous-release reset conditioner.
// Its output is the synchronous, active-high reset used by every other flop.
module reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst
);

  (* async_reg = "true" *)logic release_meta;
  (* async_reg = "true" *)logic release_sync;

  // The only asynchronous reset in the design: it lets reset assert without
  // a clock and releases it two clocks after the pin rises.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_meta <= 1'b0;
      release_sync <= 1'b0;
    end else begin
      release_meta <= 1'b1;
      release_sync <= release_meta;
    end
  end

  assign rst = ~release_sync;

endmodule

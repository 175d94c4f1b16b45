// tb_cdc_handshake: one cdc_handshake between two free-running clocks, each side reset
// through its own reset_sync from the one reset pin, as a block wires them. Both
// synchronized resets are outputs, so that the bench checks each side's outputs against
// the reset that side is in.
module tb_cdc_handshake #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             rst_n,
    input  logic             src_clk,
    input  logic             src_valid,
    input  logic [WIDTH-1:0] src_data,
    output logic             src_busy,
    output logic             src_rst,
    input  logic             dst_clk,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data,
    output logic             dst_rst
);

  // One pin term resets both sides, each through a reset_sync with ASSERT_AT_ONCE as
  // the handshake takes them: asserted at once, released by its own clock, in either
  // order.
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_src_reset_sync (
      .clk        (src_clk),
      .rst_n_async(rst_n),
      .rst        (src_rst)
  );

  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_dst_reset_sync (
      .clk        (dst_clk),
      .rst_n_async(rst_n),
      .rst        (dst_rst)
  );

  cdc_handshake #(
      .WIDTH(WIDTH)
  ) u_cdc_handshake (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

endmodule

// cdc_handshake_formal: cdc_handshake between two free, unrelated clocks.
// Proves that every load is delivered once (never lost, never twice) and
// that the source cannot load while the destination may still sample.
module cdc_handshake_formal (
    input logic       src_clk,
    input logic       dst_clk,
    input logic       rst,
    input logic       src_valid,
    input logic [3:0] src_data
);

  logic       src_busy;
  logic       dst_valid;
  logic [3:0] dst_data;
  logic [2:0] loads = '0;
  logic [2:0] deliveries = '0;
  logic [1:0] src_edges_in_reset = '0;
  logic [1:0] dst_edges_in_reset = '0;
  logic       reset_done = 1'b0;

  cdc_handshake #(
      .WIDTH(4)
  ) u_cdc (
      .src_clk  (src_clk),
      .src_rst  (rst),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst  (rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // Reset is held until each domain has seen two edges, as reset_sync does.
  always_ff @(posedge src_clk) begin
    if (rst && (src_edges_in_reset != 2'd3)) begin
      src_edges_in_reset <= src_edges_in_reset + 1'b1;
    end
  end
  always_ff @(posedge dst_clk) begin
    if (rst && (dst_edges_in_reset != 2'd3)) begin
      dst_edges_in_reset <= dst_edges_in_reset + 1'b1;
    end
  end
  always_comb begin
    if (!reset_done) begin
      assume (rst || ((src_edges_in_reset >= 2'd2) && (dst_edges_in_reset >= 2'd2)));
    end else begin
      assume (!rst);
    end
  end
  always_ff @(posedge src_clk) begin
    if (!rst) begin
      reset_done <= 1'b1;
    end
  end

  always_ff @(posedge src_clk) begin
    if (!rst && src_valid && !src_busy) begin
      loads <= loads + 1'b1;
    end
  end
  always_ff @(posedge dst_clk) begin
    if (!rst && dst_valid) begin
      deliveries <= deliveries + 1'b1;
    end
  end

  always_comb begin
    if (reset_done && !rst) begin
      a_once : assert ((loads == deliveries) || (loads == deliveries + 3'd1));
      a_no_load_while_sampled : assert (!(u_cdc.req_sync || u_cdc.ack_q) || src_busy);
      a_pending_means_busy : assert ((loads == deliveries) || src_busy);
    end
  end

endmodule

// cdc_handshake_formal: cdc_handshake between two free, unrelated clocks, each
// side reset by its own reset_sync from one reset pin that may fall and rise at
// any time, any number of times (none bounded): each load is delivered at most
// once, whole, never after a later reset, and not overtaken by a later load.
module cdc_handshake_formal (
    input logic       src_clk,
    input logic       dst_clk,
    input logic       rst_n,
    input logic       src_valid,
    input logic [3:0] src_data
);

  logic       src_rst;
  logic       dst_rst;
  logic       src_busy;
  logic       dst_valid;
  logic [3:0] dst_data;
  logic       load;
  logic [2:0] loads;
  logic [2:0] deliveries;
  logic [3:0] load_data;
  logic       reset_seen = 1'b0;
  logic       src_edge_seen = 1'b0;
  logic [3:0] dst_data_before_src_edge;
  logic       load_allowed_before_src_edge;
  logic       sampled_before_src_edge;

  // One pin term resets both sides, each through its own reset_sync, as in the
  // watchdog's wiring: asserted at once, released at the 2nd edge of each clock.
  reset_sync u_src_reset_sync (
      .clk        (src_clk),
      .rst_n_async(rst_n),
      .rst        (src_rst)
  );
  reset_sync u_dst_reset_sync (
      .clk        (dst_clk),
      .rst_n_async(rst_n),
      .rst        (dst_rst)
  );

  cdc_handshake #(
      .WIDTH(4)
  ) u_cdc (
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

  // The pin is low at the first step (nothing is known before a reset); after
  // that it is free unless ONE_RESET keeps it high once it has risen.
  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= reset_seen;
    end
  end
  always_comb begin
    assume (reset_seen);
  end
`ifdef ONE_RESET
  logic released = 1'b0;
  always_ff @(posedge src_clk or posedge rst_n) begin
    if (rst_n) begin
      released <= 1'b1;
    end else begin
      released <= released;
    end
  end
  always_comb begin
    if (released) begin
      assume (rst_n);
    end
  end
`endif

  // A load is src_valid with src_busy = 0 in a source clock out of reset.
  // loads and deliveries count since the last fall of the pin (cleared at
  // once, as both resets assert), so a delivery of a load from before a reset
  // counts against no load; the counters wrap together.
  assign load = src_valid && !src_busy && !src_rst;
  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      loads <= '0;
    end else if (load) begin
      loads <= loads + 1'b1;
    end
  end
  always_ff @(posedge src_clk) begin
    if (load) begin
      load_data <= src_data;
    end
  end
  // The user acts on dst_valid at the destination edge that ends it.
  always_ff @(posedge dst_clk or negedge rst_n) begin
    if (!rst_n) begin
      deliveries <= '0;
    end else if (dst_valid) begin
      deliveries <= deliveries + 1'b1;
    end
  end

  // The word, the load condition and the synchronized request just before
  // each source edge, so that a change of the word at that edge is judged on
  // what held then. A request seen in destination reset is flushed before the
  // destination leaves reset, so only one out of reset may still be sampled.
  always_ff @(posedge src_clk) begin
    src_edge_seen                <= 1'b1;
    dst_data_before_src_edge     <= dst_data;
    load_allowed_before_src_edge <= src_valid && !src_busy && !src_rst;
    sampled_before_src_edge      <= u_cdc.req_sync && !dst_rst;
  end

  always_comb begin
    // Reset rules, from the moment the pin falls, before any clock edge.
    a_no_valid_in_dst_reset : assert (!(dst_rst && dst_valid));
    a_no_request_seen_in_src_reset : assert (!(src_rst && u_cdc.u_req_sync.async_in));
    a_no_ack_seen_in_dst_reset : assert (!(dst_rst && u_cdc.u_ack_sync.async_in));
    // Since the last reset: deliveries = loads or one fewer (none lost, none
    // twice, none from before the reset), and dst_valid only for a pending load.
    a_once : assert ((loads == deliveries) || (loads == deliveries + 3'd1));
    a_valid_only_pending : assert (!dst_valid || (loads == deliveries + 3'd1));
    // A delivery carries the word of the latest load, whole.
    a_valid_latest_data : assert (!dst_valid || (dst_data == load_data));
    // A pending load keeps the source busy until it is delivered.
    a_pending_means_busy : assert ((loads == deliveries) || src_busy);
    // Outside resets, no load while the destination may still sample.
    if (!src_rst && !dst_rst) begin
      a_no_load_while_sampled : assert (!(u_cdc.req_sync || u_cdc.ack_q) || src_busy);
    end
    // The word has no reset: it changes only at a source edge that loads,
    // and never under a request that the destination may still sample.
    if (src_edge_seen && (dst_data != dst_data_before_src_edge)) begin
      a_data_only_at_load : assert (load_allowed_before_src_edge);
      a_data_stable_under_request : assert (!sampled_before_src_edge);
    end
  end

`ifdef COVER
  // Reachability of the cases the proof is about: a delivery after a reset
  // that came in operation (after a delivery), a delivery after a reset that
  // dropped a pending load, and either side leaving reset first.
  logic delivered = 1'b0;
  logic reset_after_delivery = 1'b0;
  logic reset_with_load_pending = 1'b0;
  always_ff @(posedge dst_clk) begin
    if (dst_valid) begin
      delivered <= 1'b1;
    end
  end
  always_ff @(negedge rst_n) begin
    reset_after_delivery    <= reset_after_delivery || delivered;
    reset_with_load_pending <= reset_with_load_pending || (loads != deliveries);
  end
  always_comb begin
    c_delivery_after_reset_in_operation : cover (dst_valid && reset_after_delivery);
    c_delivery_after_dropped_load : cover (dst_valid && reset_with_load_pending);
    c_src_released_first : cover (reset_after_delivery && !src_rst && dst_rst && src_busy);
    c_dst_released_first : cover (reset_after_delivery && src_rst && !dst_rst);
  end
`endif

endmodule

// cdc_handshake_checker: four-phase order and reset rules of one cdc_handshake:
// loads only while idle, data changed only at a load, each load delivered at
// most once and whole, nothing from before a reset after it, nothing seen from
// a side in reset. The first edge of each clock, which may come before reset
// reaches the flops, is never checked.
module cdc_handshake_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             src_valid,
    input logic [WIDTH-1:0] src_data,
    input logic             src_busy,
    input logic             req_q,
    input logic             req_to_dst,
    input logic             ack_sync,
    input logic [WIDTH-1:0] data_q,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             req_sync,
    input logic             ack_q,
    input logic             ack_to_src,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data
);

  // The first edge of a clock may come before reset has reached the flops.
  bit src_started;
  initial src_started = 1'b0;
  always @(posedge src_clk) src_started <= 1'b1;
  bit dst_started;
  initial dst_started = 1'b0;
  always @(posedge dst_clk) dst_started <= 1'b1;

  logic [2:0] loads;  // counted in the source domain
  logic [2:0] deliveries;  // counted in the destination domain
  logic [2:0] in_flight;

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      loads <= '0;
    end else if (src_valid && !src_busy) begin
      loads <= loads + 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      deliveries <= '0;
    end else if (dst_valid) begin
      deliveries <= deliveries + 1'b1;
    end
  end

  assign in_flight = loads - deliveries;

  // Reset epochs: counted at the assertion of either reset, which comes
  // before any clock edge; a load records the epoch it was made in and its
  // word, which the one delivery it may have must match.
  int unsigned resets_seen;
  initial resets_seen = 0;
  always @(posedge src_rst or posedge dst_rst) resets_seen <= resets_seen + 1;

  bit                      load_seen;
  int unsigned             load_epoch;
  logic        [WIDTH-1:0] load_word;
  initial load_seen = 1'b0;
  always @(posedge src_clk) begin
    if (!src_rst && src_valid && !src_busy) begin
      load_seen  <= 1'b1;
      load_epoch <= resets_seen;
      load_word  <= src_data;
    end
  end

  // Both counters have been cleared by the time both sides are out of reset,
  // whatever the order of the releases; a load while the destination is
  // still in reset is delivered after it and counts.
  a_delivered_once :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || !dst_started)
    in_flight <= 3'd1)
  else $error("cdc_handshake: a transfer lost or delivered twice");

  a_delivered_whole :
  assert property (@(posedge dst_clk) disable iff (!dst_started) dst_valid |-> (dst_data == load_word))
  else $error("cdc_handshake: delivered word differs from the word loaded");

  a_no_stale_delivery :
  assert property (@(posedge dst_clk) disable iff (!dst_started)
    dst_valid |-> (load_seen && (load_epoch == resets_seen)))
  else $error("cdc_handshake: a request from before a reset delivered after it");

  // A destination in reset holds what its synchronizer had until its own
  // edges flush it; only a destination out of reset may sample.
  a_no_load_while_sampled :
  assert property (@(posedge src_clk) disable iff (!src_started)
    (!dst_rst && (req_sync || ack_q)) |-> src_busy)
  else $error("cdc_handshake: source idle while the destination may sample");

  a_no_valid_while_busy :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_started) src_valid |-> !src_busy)
  else $error("cdc_handshake: src_valid while busy");

  a_data_held_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_started) src_busy |=> $stable(data_q))
  else $error("cdc_handshake: data changed while busy");

  a_data_only_at_load :
  assert property (@(posedge src_clk) disable iff (!src_started) $changed(
      data_q
  ) |-> $past(
      !src_rst && src_valid && !src_busy
  ))
  else $error("cdc_handshake: data changed without a load");

  a_req_rises_on_load :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_started) $rose(
      req_q
  ) |-> $past(
      src_valid && !src_busy
  ))
  else $error("cdc_handshake: request raised without a load");

  a_req_falls_on_ack :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_started) $fell(
      req_q
  ) |-> $past(
      ack_sync
  ))
  else $error("cdc_handshake: request dropped before the acknowledge");

  // Sampled on the destination clock: the word never moves while the
  // destination out of reset can see the request, whatever the source's
  // reset does.
  a_data_stable_at_destination :
  assert property (@(posedge dst_clk) disable iff (!dst_started) (req_sync && !dst_rst) |-> $stable(
      data_q
  ))
  else $error("cdc_handshake: data changed while the destination sees the request");

  a_ack_follows_req :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_started) ##1 ack_q == $past(
      req_sync
  ))
  else $error("cdc_handshake: acknowledge does not follow the synchronized request");

  a_dst_valid_one_clock :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_started) dst_valid |=> !dst_valid)
  else $error("cdc_handshake: dst_valid longer than one clock");

  // From the moment a reset asserts, before any clock edge: checked whenever
  // a value settles, and at every edge.
  always_comb begin
    a_no_valid_in_reset :
    assert final (!(dst_rst && dst_valid))
    else $error("cdc_handshake: dst_valid while the destination is in reset");
    a_no_request_from_reset :
    assert final (!(src_rst && req_to_dst))
    else $error("cdc_handshake: request seen from a source in reset");
    a_no_ack_from_reset :
    assert final (!(dst_rst && ack_to_src))
    else $error("cdc_handshake: acknowledge seen from a destination in reset");
  end

  a_no_valid_at_reset_edge :
  assert property (@(posedge dst_clk) disable iff (!dst_started) dst_rst |-> !dst_valid)
  else $error("cdc_handshake: dst_valid at an edge in reset");

  c_transfer :
  cover property (@(posedge dst_clk) disable iff (dst_rst) dst_valid);
  c_reload :
  cover property (@(posedge src_clk) disable iff (src_rst) $fell(src_busy) ##1 req_q);
  c_reset_under_request :
  cover property (@(posedge dst_clk) dst_rst && req_sync);

endmodule

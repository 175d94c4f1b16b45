// cdc_handshake_checker: four-phase order and reset rules of one cdc_handshake:
// the word loaded at every idle source edge with src_valid, in reset too, and at
// no other; requests only out of reset; dst_valid and dst_data changed only at a
// dst_clk edge; each request delivered at most once, whole; nothing loaded in or
// before a reset taken after it. The first edge of each clock is never checked.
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

  // The specification's take: the synchronized request is new.
  logic take;
  assign take = req_sync && !ack_q;

  // A load: src_valid at a source edge with src_busy = 0, whatever src_rst; the
  // word register takes src_data there. Out of reset it is also a request and
  // raises req_q; in reset it raises none and is dropped.
  logic load;
  logic request;
  assign load    = src_valid && !src_busy;
  assign request = load && !src_rst;

  logic [2:0] requests;  // counted in the source domain; a load in reset is never delivered
  logic [2:0] deliveries;  // counted in the destination domain
  logic [2:0] in_flight;

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      requests <= '0;
    end else if (request) begin
      requests <= requests + 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      deliveries <= '0;
    end else if (dst_valid) begin
      deliveries <= deliveries + 1'b1;
    end
  end

  assign in_flight = requests - deliveries;

  // Reset epochs: counted at the assertion of either reset, which comes
  // before any clock edge; every load, in reset too, records the epoch it was
  // made in, whether it was a request, and its word. A take for delivery must
  // be of the latest load, a request of the current epoch, and the delivery
  // that follows it must carry the word recorded at that take.
  int unsigned resets_seen;
  initial resets_seen = 0;
  always @(posedge src_rst or posedge dst_rst) resets_seen <= resets_seen + 1;

  bit                      load_seen;
  int unsigned             load_epoch;
  bit                      load_requested;
  logic        [WIDTH-1:0] load_word;
  initial load_seen = 1'b0;
  always @(posedge src_clk) begin
    if (load) begin
      load_seen      <= 1'b1;
      load_epoch     <= resets_seen;
      load_requested <= !src_rst;
      load_word      <= src_data;
    end
  end

  logic [WIDTH-1:0] taken_word;
  always @(posedge dst_clk) begin
    if (take && !dst_rst) begin
      taken_word <= load_word;
    end
  end

  // Both counters have been cleared by the time both sides are out of reset,
  // whatever the order of the releases; a request while the destination is
  // still in reset is delivered after it and counts.
  a_delivered_once :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || !dst_started)
    in_flight <= 3'd1)
  else $error("cdc_handshake: a transfer lost or delivered twice");

  // A reset that asserts in the clock of dst_valid does not withdraw it: the
  // edge that ends that clock delivers the word whole, in reset or not.
  a_delivered_whole :
  assert property (@(posedge dst_clk) disable iff (!dst_started) ##1 dst_valid |-> (dst_data == taken_word))
  else $error("cdc_handshake: delivered word differs from the word loaded");

  a_no_stale_take :
  assert property (@(posedge dst_clk) disable iff (!dst_started)
    (take && !dst_rst) |-> (load_seen && (load_epoch == resets_seen)))
  else $error("cdc_handshake: a request from before a reset taken after it");

  // A load in reset raises no request: a take out of reset after it, with no
  // request since, would deliver a word loaded in reset.
  a_no_take_of_reset_load :
  assert property (@(posedge dst_clk) disable iff (!dst_started)
    (take && !dst_rst) |-> (!load_seen || load_requested))
  else $error("cdc_handshake: a word loaded in reset taken for delivery");

  a_valid_after_take :
  assert property (@(posedge dst_clk) disable iff (!dst_started) ##1 dst_valid == $past(
      take && !dst_rst
  ))
  else $error("cdc_handshake: dst_valid not exactly the clock after a take out of reset");

  a_no_delivery_from_reset_edge :
  assert property (@(posedge dst_clk) disable iff (!dst_started) dst_rst |=> !dst_valid)
  else $error("cdc_handshake: a delivery decided at an edge in reset");

  a_dst_valid_one_clock :
  assert property (@(posedge dst_clk) disable iff (!dst_started) dst_valid |=> !dst_valid)
  else $error("cdc_handshake: dst_valid longer than one clock");

  a_dst_data_only_at_take :
  assert property (@(posedge dst_clk) disable iff (!dst_started) ##1 $changed(
      dst_data
  ) |-> $past(
      take
  ))
  else $error("cdc_handshake: dst_data changed without a take");

  // dst_valid and dst_data reach users that the destination reset may not
  // reset, so they change only at a dst_clk edge, never when only a reset
  // moves.
  edge_only_checker #(
      .WIDTH(1),
      .NAME ("cdc_handshake: dst_valid")
  ) u_dst_valid_only_at_edge (
      .clk    (dst_clk),
      .enable (dst_started),
      .watched(dst_valid)
  );

  edge_only_checker #(
      .WIDTH(WIDTH),
      .NAME ("cdc_handshake: dst_data")
  ) u_dst_data_only_at_edge (
      .clk    (dst_clk),
      .enable (dst_started),
      .watched(dst_data)
  );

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

  // The word register has no reset and no reset is a term of its load: it
  // takes src_data at every load, in reset too, and changes at no other edge.
  a_data_loaded_at_every_load :
  assert property (@(posedge src_clk) disable iff (!src_started) load |=> (data_q == $past(
      src_data
  )))
  else $error("cdc_handshake: data not loaded at a load");

  a_data_only_at_load :
  assert property (@(posedge src_clk) disable iff (!src_started) $changed(data_q) |-> $past(load))
  else $error("cdc_handshake: data changed without a load");

  // A request rises only at a load out of reset; a load in reset is dropped.
  a_req_rises_on_request :
  assert property (@(posedge src_clk) disable iff (!src_started) $rose(req_q) |-> $past(request))
  else $error("cdc_handshake: request raised without a load out of reset");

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

  // Each reset masks what the other side's synchronizer sees from the moment
  // it asserts, before any clock edge: checked whenever a value settles.
  always_comb begin
    a_no_request_from_reset :
    assert final (!(src_rst && req_to_dst))
    else $error("cdc_handshake: request seen from a source in reset");
    a_no_ack_from_reset :
    assert final (!(dst_rst && ack_to_src))
    else $error("cdc_handshake: acknowledge seen from a destination in reset");
  end

  c_transfer :
  cover property (@(posedge dst_clk) disable iff (dst_rst) dst_valid);
  c_reload :
  cover property (@(posedge src_clk) disable iff (src_rst) $fell(src_busy) ##1 req_q);
  c_reset_under_request :
  cover property (@(posedge dst_clk) dst_rst && req_sync);
  c_reset_in_valid_clock :
  cover property (@(posedge dst_clk) dst_rst && dst_valid);
  c_load_in_reset :
  cover property (@(posedge src_clk) src_rst && load);

endmodule

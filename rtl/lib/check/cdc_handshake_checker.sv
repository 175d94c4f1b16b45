// cdc_handshake_checker: four-phase order of one cdc_handshake: a load only
// while idle and never while the destination may sample, data held while
// busy, every load delivered exactly once, acknowledge following the request.
// The first edge of each clock, which may come before reset reaches the
// flops, is never checked.
module cdc_handshake_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             src_valid,
    input logic             src_busy,
    input logic             req_q,
    input logic             ack_sync,
    input logic [WIDTH-1:0] data_q,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             req_sync,
    input logic             ack_q,
    input logic             dst_valid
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

  a_delivered_once :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || !dst_started)
    in_flight <= 3'd1)
  else $error("cdc_handshake: a transfer lost or delivered twice");

  a_no_load_while_sampled :
  assert property (@(posedge src_clk) disable iff (src_rst || dst_rst || !src_started)
    (req_sync || ack_q) |-> src_busy)
  else $error("cdc_handshake: source idle while the destination may sample");

  a_no_valid_while_busy :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_started) src_valid |-> !src_busy)
  else $error("cdc_handshake: src_valid while busy");

  a_data_held_while_busy :
  assert property (@(posedge src_clk) disable iff (src_rst || dst_rst || !src_started)
    src_busy |=> $stable(
      data_q
  ))
  else $error("cdc_handshake: data changed while busy");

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
  // destination can see the request.
  a_data_stable_at_destination :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || !dst_started)
    req_sync |-> $stable(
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

  c_transfer :
  cover property (@(posedge dst_clk) disable iff (dst_rst) dst_valid);
  c_reload :
  cover property (@(posedge src_clk) disable iff (src_rst) $fell(src_busy) ##1 req_q);

endmodule

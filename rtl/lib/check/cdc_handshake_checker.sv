// cdc_handshake_checker: four-phase order of one cdc_handshake: a load only
// while idle, data held while busy and stable whenever the destination sees
// the request, one dst_valid per transfer, acknowledge following the request.
// A clock edge at time 0, before reset is applied, is never checked.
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

  a_no_valid_while_busy :
  assert property (@(posedge src_clk) disable iff (src_rst || $time == 0) src_valid |-> !src_busy)
  else $error("cdc_handshake: src_valid while busy");

  a_data_held_while_busy :
  assert property (@(posedge src_clk) disable iff (src_rst || dst_rst || $time == 0)
    src_busy |=> $stable(
      data_q
  ))
  else $error("cdc_handshake: data changed while busy");

  a_req_rises_on_load :
  assert property (@(posedge src_clk) disable iff (src_rst || $time == 0) $rose(
      req_q
  ) |-> $past(
      src_valid && !src_busy
  ))
  else $error("cdc_handshake: request raised without a load");

  a_req_falls_on_ack :
  assert property (@(posedge src_clk) disable iff (src_rst || $time == 0) $fell(
      req_q
  ) |-> $past(
      ack_sync
  ))
  else $error("cdc_handshake: request dropped before the acknowledge");

  // Sampled on the destination clock: the word never moves while the
  // destination can see the request.
  a_data_stable_at_destination :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || $time == 0)
    req_sync |-> $stable(
      data_q
  ))
  else $error("cdc_handshake: data changed while the destination sees the request");

  a_ack_follows_req :
  assert property (@(posedge dst_clk) disable iff (dst_rst || $time == 0) ##1 ack_q == $past(
      req_sync
  ))
  else $error("cdc_handshake: acknowledge does not follow the synchronized request");

  a_dst_valid_one_clock :
  assert property (@(posedge dst_clk) disable iff (dst_rst || $time == 0) dst_valid |=> !dst_valid)
  else $error("cdc_handshake: dst_valid longer than one clock");

  c_transfer :
  cover property (@(posedge dst_clk) disable iff (dst_rst) dst_valid);
  c_reload :
  cover property (@(posedge src_clk) disable iff (src_rst) $fell(src_busy) ##1 req_q);

endmodule

// cdc_handshake: a word from one clock domain to another with a four-phase
// request/acknowledge handshake; the only place this structure is written.
// The destination outputs are flops of dst_clk: an asynchronously asserted
// reset never reaches a user that it does not reset between two edges.
module cdc_handshake #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             src_clk,
    input  logic             src_rst,
    input  logic             src_valid,  // ignored while src_busy
    input  logic [WIDTH-1:0] src_data,
    output logic             src_busy,
    input  logic             dst_clk,
    input  logic             dst_rst,
    output logic             dst_valid,  // one destination clock per transfer
    output logic [WIDTH-1:0] dst_data    // undefined until the first take
);

  logic             req_q;
  logic [WIDTH-1:0] data_q;
  logic             ack_q;
  logic             req_to_dst;
  logic             ack_to_src;
  logic             req_sync;
  logic             ack_sync;
  logic             take;
  logic             valid_q;
  logic [WIDTH-1:0] word_q;

  // Each side's reset masks what the other side's synchronizer sees from the
  // moment it asserts, before any clock edge, so the two halves are flushed
  // in any order and at any reset width. These gates feed only a sync_2ff,
  // whose first stage is made to take an asynchronous input; the one pulse
  // they can pass is a runt when the reset asserts at the very edge at which
  // the flop rises, and the far side, reset by the same pin term at the same
  // moment, clears its synchronizer at its own edges before it leaves reset.
  assign req_to_dst = req_q && !src_rst;
  assign ack_to_src = ack_q && !dst_rst;

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk     (dst_clk),
      .rst     (dst_rst),
      .async_in(req_to_dst),
      .sync_out(req_sync)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk     (src_clk),
      .rst     (src_rst),
      .async_in(ack_to_src),
      .sync_out(ack_sync)
  );

  assign src_busy = req_q || ack_sync;

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      req_q <= 1'b0;
    end else if (src_valid && !src_busy) begin
      req_q <= 1'b1;
    end else if (req_q && ack_sync) begin
      req_q <= 1'b0;
    end
  end

  // Data without reset: a reset that cleared it could change the word under
  // a request the destination has already synchronized. It loads whenever the
  // source is idle, in reset too, so that no asserting reset can split it; in
  // reset the load raises no request, and a destination that may still hold
  // an older one is in reset by the same pin term.
  always_ff @(posedge src_clk) begin
    if (src_valid && !src_busy) begin
      data_q <= src_data;
    end
  end

  // A transfer is taken at the edge at which the synchronized request is new.
  assign take = req_sync && !ack_q;

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      ack_q   <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      ack_q   <= req_sync;
      valid_q <= take;
    end
  end

  // Loaded at a take whatever the reset: a reset asserted near that edge can
  // catch valid_q, never the word the user reads with it, and valid_q has a
  // whole destination clock to resolve before any user reads it. No reset:
  // the word changes only at a take.
  always_ff @(posedge dst_clk) begin
    if (take) begin
      word_q <= data_q;
    end
  end

  assign dst_valid = valid_q;
  assign dst_data  = word_q;

endmodule

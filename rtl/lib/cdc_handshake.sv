// cdc_handshake: a word from one clock domain to another with a four-phase
// request/acknowledge handshake; the only place this structure is written.
// The data register changes only at a load, so it is stable whenever the
// destination samples it on the synchronized request, resets included.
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
    output logic [WIDTH-1:0] dst_data    // undefined until the first load
);

  logic             req_q;
  logic [WIDTH-1:0] data_q;
  logic             ack_q;
  logic             req_to_dst;
  logic             ack_to_src;
  logic             req_sync;
  logic             ack_sync;

  // Each side's reset masks what the other side sees of it from the moment
  // it asserts, before any clock edge, so the two halves are flushed in any
  // order and at any reset width. Both resets come from a reset_sync, so
  // each gate is an AND of two flop outputs: the reset rises asynchronously
  // and can only force the crossing signal low; it falls at an edge of its
  // own clock at which the flop it gates has been held at 0 by that same
  // reset since the edge before (reset_sync releases at the 2nd edge after
  // the pin rises, the 1st clears the flop), so the release never changes
  // the gated signal. The one pulse the gate can pass is a runt when the
  // reset asserts at the very edge at which the flop rises: the far side is
  // reset by the same pin term at the same moment and ignores what its
  // synchronizer holds until it has flushed it at its own edges.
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
  // a request the destination has already synchronized. It loads only while
  // the source is out of reset and idle, when no request is in flight.
  always_ff @(posedge src_clk) begin
    if (!src_rst && src_valid && !src_busy) begin
      data_q <= src_data;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= req_sync;
    end
  end

  // Gated by the reset itself, not only by the flops it clears: those clear
  // only at the next dst_clk edge, the very edge at which a user that this
  // reset does not reach would take the word.
  assign dst_valid = req_sync && !ack_q && !dst_rst;
  assign dst_data  = data_q;

endmodule

// cdc_handshake: a word from one clock domain to another with a four-phase
// request/acknowledge handshake; the only place this structure is written.
// The data register is held while busy, so it is stable whenever the
// destination samples it on the synchronized request.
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
    output logic [WIDTH-1:0] dst_data
);

  logic             req_q;
  logic [WIDTH-1:0] data_q;
  logic             ack_q;
  logic             req_sync;
  logic             ack_sync;

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk     (dst_clk),
      .rst     (dst_rst),
      .async_in(req_q),
      .sync_out(req_sync)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk     (src_clk),
      .rst     (src_rst),
      .async_in(ack_q),
      .sync_out(ack_sync)
  );

  assign src_busy = req_q || ack_sync;

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      req_q  <= 1'b0;
      data_q <= '0;
    end else if (src_valid && !src_busy) begin
      req_q  <= 1'b1;
      data_q <= src_data;
    end else if (req_q && ack_sync) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= req_sync;
    end
  end

  assign dst_valid = req_sync && !ack_q;
  assign dst_data  = data_q;

endmodule

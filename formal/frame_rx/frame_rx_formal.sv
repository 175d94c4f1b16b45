// frame_rx_formal: proof harness of frame_rx with free receiver beats, tick
// and ready: a descriptor is ACK only if the frame's last two bytes equal the
// CRC-16 of its CMD..PAYLOAD bytes, computed here by a bytewise formula of
// its own.
module frame_rx_formal
  import overseer_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       tick,
    input logic       rx_valid,
    input logic [7:0] rx_data,
    input logic       rx_framing_error,
    input logic       rx_line_break,
    input logic       rx_overrun,
    input logic       rx_line_active,
    input logic       cmd_ready
);

  baud_tick_if baud ();
  uart_rx_if rx_in ();
  cmd_if cmd_out ();

  assign baud.tick           = tick;
  assign rx_in.valid         = rx_valid;
  assign rx_in.data          = rx_data;
  assign rx_in.framing_error = rx_framing_error;
  assign rx_in.line_break    = rx_line_break;
  assign rx_in.overrun       = rx_overrun;
  assign rx_in.line_active   = rx_line_active;
  assign cmd_out.ready       = cmd_ready;

  frame_rx u_frame_rx (
      .clk    (clk),
      .rst    (rst),
      .baud   (baud),
      .rx_in  (rx_in),
      .cmd_out(cmd_out)
  );

  // The first clock is a reset clock; every clock after it is checked.
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

  // CRC-16/CCITT of one more byte, MSB first, in the bytewise form of
  // binascii.crc_hqx; frame_rx's CRC unit shifts bit by bit.
  function automatic logic [15:0] crc_after(input logic [15:0] crc, input logic [7:0] data);
    logic [7:0] mixed;
    mixed = crc[15:8] ^ data;
    mixed = mixed ^ (mixed >> 4);
    return {crc[7:0], 8'h00} ^ {mixed[3:0], 12'h000} ^ {3'b000, mixed, 5'b00000} ^ {8'h00, mixed};
  endfunction

  // ---------------------------------------------------------------------------
  // The harness's view of the frame: the CRC over every clean byte since the
  // SOF that frame_rx took while hunting, and the last two bytes.
  // ---------------------------------------------------------------------------
  logic        clean_beat;
  logic        hunting;
  logic [15:0] crc_all_q;  // over every byte after the SOF
  logic [15:0] crc_but_one_q;  // without the last byte
  logic [15:0] crc_but_two_q;  // without the last two bytes
  logic [ 7:0] last_byte_q;
  logic [ 7:0] byte_before_last_q;

  assign clean_beat = rx_valid && !rx_framing_error && !rx_line_break;
  assign hunting = u_frame_rx.u_state_probe.hunt;

  always_ff @(posedge clk) begin
    if (clean_beat && hunting && (rx_data == SofRequest)) begin
      crc_all_q <= CrcInit;
    end else if (clean_beat && !hunting) begin
      crc_all_q          <= crc_after(crc_all_q, rx_data);
      crc_but_one_q      <= crc_all_q;
      crc_but_two_q      <= crc_but_one_q;
      last_byte_q        <= rx_data;
      byte_before_last_q <= last_byte_q;
    end
  end

  always_ff @(posedge clk) begin
    if (checks_on && cmd_out.valid && (cmd_out.error == StatusAck)) begin
      a_ack_only_with_good_crc : assert ({byte_before_last_q, last_byte_q} == crc_but_two_q);
      a_ack_carries_its_crc : assert (cmd_out.crc == {byte_before_last_q, last_byte_q});
    end
  end

  // Lemmas that make the proof inductive: the harness's CRC and frame_rx's
  // CRC unit agree, byte for byte, through the frame.

  always_ff @(posedge clk) begin
    if (checks_on) begin
      l_crc_in_frame :
      assert (!u_frame_rx.u_state_probe.in_frame_crc_open || (crc_all_q == u_frame_rx.crc_value));
      l_crc_at_crc_lo :
      assert (!u_frame_rx.u_state_probe.crc_lo ||
          ((crc_but_one_q == u_frame_rx.crc_value) && (last_byte_q == u_frame_rx.crc_hi_q)));
      l_crc_at_valid :
      assert (!(cmd_out.valid && (cmd_out.error == StatusAck)) ||
          ((crc_but_two_q == u_frame_rx.crc_value) &&
           ({byte_before_last_q, last_byte_q} == u_frame_rx.crc_received)));
    end
  end

endmodule

// frame_tx_checker: frame_tx sends one whole response per header, never two
// at once: 5A, STATUS, SEQ, LEN, exactly LEN payload bytes, then the CRC of
// STATUS..PAYLOAD from the checker's own byte-wise CRC; handshakes hold.
// A clock edge at time 0, before reset is applied, is never checked.
module frame_tx_checker
  import overseer_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   hdr_valid,
    input logic                   hdr_ready,
    input logic [            7:0] status,
    input logic [            7:0] sequence_number,
    input logic [LengthWidth-1:0] length,
    input logic                   byte_valid,
    input logic                   byte_ready,
    input logic [            7:0] byte_data,
    input logic                   idle,
    input logic                   tx_valid,
    input logic                   tx_ready,
    input logic [            7:0] tx_data,
    input logic                   state_legal,
    input logic                   state_drain
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  logic                   header_beat;
  logic                   payload_beat;
  logic                   tx_beat;
  logic                   in_response;
  logic [            7:0] beat_index;
  logic [            7:0] payload_taken;
  logic [            7:0] last_payload;
  logic [            7:0] expected_status;
  logic [            7:0] expected_sequence;
  logic [LengthWidth-1:0] expected_length;
  logic [            7:0] payload_end;
  logic [           15:0] reference_crc;

  function automatic logic [15:0] crc_byte_update(input logic [15:0] crc, input logic [7:0] data);
    logic [7:0] mixed;
    mixed = crc[15:8] ^ data;
    mixed = mixed ^ (mixed >> 4);
    return {crc[7:0], 8'h00} ^ {mixed[3:0], 12'h000} ^ {3'b000, mixed, 5'b00000} ^ {8'h00, mixed};
  endfunction

  assign header_beat = hdr_valid && hdr_ready;
  assign payload_beat = byte_valid && byte_ready;
  assign tx_beat = tx_valid && tx_ready;
  // Index of the first CRC byte: after SOF, STATUS, SEQ, LEN and the payload.
  assign payload_end = 8'(expected_length) + 8'd4;

  // The checker's view of the response in flight.
  always_ff @(posedge clk) begin
    if (rst) begin
      in_response       <= 1'b0;
      beat_index        <= '0;
      payload_taken     <= '0;
      last_payload      <= '0;
      expected_status   <= '0;
      expected_sequence <= '0;
      expected_length   <= '0;
      reference_crc     <= CrcInit;
    end else begin
      if (header_beat) begin
        in_response       <= 1'b1;
        beat_index        <= '0;
        payload_taken     <= '0;
        expected_status   <= status;
        expected_sequence <= sequence_number;
        expected_length   <= length;
        reference_crc     <= CrcInit;
      end else begin
        if (payload_beat) begin
          payload_taken <= payload_taken + 1'b1;
          last_payload  <= byte_data;
        end
        if (tx_beat) begin
          beat_index <= beat_index + 1'b1;
          if ((beat_index >= 8'd1) && (beat_index < payload_end)) begin
            reference_crc <= crc_byte_update(reference_crc, tx_data);
          end
          if (beat_index == payload_end + 8'd1) begin
            in_response <= 1'b0;
          end
        end
      end
    end
  end

  a_tx_valid_holds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tx_valid && !tx_ready |=> tx_valid)
  else $error("frame_tx: tx_out.valid dropped before ready");

  a_tx_data_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tx_valid && !tx_ready |=> $stable(
      tx_data
  ))
  else $error("frame_tx: tx_out.data changed while waiting for ready");

  // Obligations of the rsp_if source, checked at this sink too.
  a_hdr_valid_holds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      {status, sequence_number, length}
  ))
  else $error("frame_tx: rsp_in header changed while waiting for hdr_ready");

  a_byte_valid_holds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    byte_valid && !byte_ready |=> byte_valid && $stable(
      byte_data
  ))
  else $error("frame_tx: rsp_in byte changed while waiting for byte_ready");

  a_one_response_at_a_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) header_beat |-> !in_response)
  else $error("frame_tx: second header taken before the first response ended");

  a_idle_means_no_response :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) idle == !in_response)
  else $error("frame_tx: idle does not match the response in flight");

  a_no_byte_outside_response :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tx_valid |-> in_response)
  else $error("frame_tx: byte sent outside a response");

  a_no_pull_outside_payload :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    payload_beat |-> in_response && (payload_taken < 8'(expected_length)))
  else $error("frame_tx: payload byte pulled beyond LEN");

  a_sof :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == 8'd0) |-> tx_data == SofResponse)
  else $error("frame_tx: first byte is not the response SOF");

  a_status :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == 8'd1) |-> tx_data == expected_status)
  else $error("frame_tx: STATUS byte differs from the header");

  a_sequence :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == 8'd2) |-> tx_data == expected_sequence)
  else $error("frame_tx: SEQ byte differs from the header");

  a_length :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == 8'd3) |-> tx_data == 8'(expected_length))
  else $error("frame_tx: LEN byte differs from the header");

  a_payload_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index >= 8'd4) && (beat_index < payload_end)
      |-> (tx_data == last_payload) && (payload_taken == beat_index - 8'd3))
  else $error("frame_tx: payload byte not the one taken from rsp_in");

  a_payload_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == payload_end) |-> payload_taken == 8'(expected_length))
  else $error("frame_tx: CRC sent before LEN payload bytes");

  a_crc_hi :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == payload_end) |-> tx_data == reference_crc[15:8])
  else $error("frame_tx: CRC_HI wrong");

  a_crc_lo :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tx_beat && (beat_index == payload_end + 8'd1) |-> tx_data == reference_crc[7:0])
  else $error("frame_tx: CRC_LO wrong");

  a_state_legal :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_legal)
  else $error("frame_tx: illegal state");

  a_drain_holds_byte :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_drain |-> tx_valid)
  else $error("frame_tx: waiting for the last byte with none pending");

  c_empty_payload :
  cover property (@(posedge clk) disable iff (rst) header_beat && (length == '0));
  c_full_payload :
  cover property (@(posedge clk) disable iff (rst)
    header_beat && (length == LengthWidth'(MaxResponsePayload)));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) hdr_valid && !hdr_ready ##1 header_beat);

endmodule

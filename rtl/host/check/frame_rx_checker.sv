// frame_rx_checker: descriptor timing and contents of frame_rx: one-clock
// valid, the clock after the last byte's beat or after the idle gap, legal
// codes, SEQ 0 on line-error NAKs, the length rule and CRC of every ACK,
// the inter-byte timeout, the idle gap and the payload buffer under the hold.
// A clock edge at time 0, before reset is applied, is never checked.
module frame_rx_checker
  import overseer_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic                        tick,
    input logic                        rx_valid,
    input logic                        rx_ready,
    input logic                        rx_framing_error,
    input logic                        rx_line_break,
    input logic                        rx_line_active,
    input logic                        cmd_valid,
    input logic [            7:0]      cmd_error,
    input logic [            7:0]      cmd_command,
    input logic [            7:0]      cmd_sequence_number,
    input logic [LengthWidth-1:0]      cmd_length,
    input logic [           15:0]      cmd_crc,
    input logic [           15:0]      crc_value,
    input logic                        state_payload,
    input logic                        state_crc_lo,
    input logic                        state_discard,
    input logic                        in_frame,
    input logic [            7:0]      payload_index,
    input logic [            7:0]      last_index,
    input logic [ MaxPayload-1:0][7:0] cmd_payload,
    input logic                        payload_hold
);

  localparam int unsigned TimeoutTicks = InterByteTimeoutBits * OversampleRate;
  localparam int unsigned IdleGapTicks = IdleGapBits * OversampleRate;

  logic        line_nak;
  logic        clean_beat;
  logic        frame_nak;
  logic        rx_quiet;
  logic [15:0] beat_ticks;
  logic [15:0] gap_quiet_ticks;

  assign rx_quiet = !rx_valid && !rx_line_active;

  // The checker's own counts of 16x ticks: since the last beat, and with the
  // receiver quiet since the frame was abandoned.
  always_ff @(posedge clk) begin
    if (rst || rx_valid) begin
      beat_ticks <= '0;
    end else if (tick && (beat_ticks != '1)) begin
      beat_ticks <= beat_ticks + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !state_discard || !rx_quiet) begin
      gap_quiet_ticks <= '0;
    end else if (tick && (gap_quiet_ticks != '1)) begin
      gap_quiet_ticks <= gap_quiet_ticks + 1'b1;
    end
  end

  function automatic logic length_is_legal(input logic [7:0] command,
                                           input logic [LengthWidth-1:0] length);
    unique case (command)
      CmdInfo, CmdHalt, CmdRun, CmdStep, CmdResetCore, CmdStatus:
      return length == LengthWidth'(LenNone);
      CmdRegRead: return length == LengthWidth'(LenRegRead);
      CmdRegWrite: return length == LengthWidth'(LenRegWrite);
      CmdProgRead: return length == LengthWidth'(LenProgRead);
      CmdMmioRead: return length == LengthWidth'(LenMmioRead);
      CmdMmioWrite: return length == LengthWidth'(LenMmioWrite);
      CmdProgWrite:
      return (length >= LengthWidth'(LenProgWriteMin)) && (length <= LengthWidth'(LenProgWriteMax)) && !length[0];
      default: return 1'b0;
    endcase
  endfunction

  // A payload byte of the frame in progress came while cmd_exec held the
  // buffer; cleared by the frame's descriptor.
  logic held_in_frame;

  always_ff @(posedge clk) begin
    if (rst || cmd_valid) begin
      held_in_frame <= 1'b0;
    end else if (clean_beat && state_payload && payload_hold) begin
      held_in_frame <= 1'b1;
    end
  end

  assign clean_beat = rx_valid && rx_ready && !rx_framing_error && !rx_line_break;
  assign line_nak   = cmd_error inside {NakFramingError, NakBreak, NakTimeout};
  assign frame_nak  = cmd_error inside {NakBadCrc, NakUnknownCommand, NakBadLength};

  a_rx_always_ready :
  assert property (@(posedge clk) disable iff (rst || $time == 0) rx_ready)
  else $error("frame_rx: rx_in.ready low");

  a_valid_one_clock :
  assert property (@(posedge clk) disable iff (rst || $time == 0) cmd_valid |=> !cmd_valid)
  else $error("frame_rx: cmd_out.valid longer than one clock");

  a_error_legal :
  assert property (@(posedge clk) disable iff (rst || $time == 0) cmd_valid |-> (cmd_error == StatusAck) || line_nak
      || frame_nak || (cmd_error == NakBusy))
  else $error("frame_rx: illegal descriptor code %0h", cmd_error);

  a_frame_after_last_beat :
  assert property (@(posedge clk) disable iff (rst || $time == 0) cmd_valid && !line_nak |-> $past(
      clean_beat && state_crc_lo
  ))
  else $error("frame_rx: frame descriptor not the clock after the CRC_LO beat");

  a_last_beat_gives_descriptor :
  assert property (@(posedge clk) disable iff (rst || $time == 0) clean_beat && state_crc_lo |=> cmd_valid)
  else $error("frame_rx: CRC_LO beat without a descriptor");

  a_line_nak_after_gap :
  assert property (@(posedge clk) disable iff (rst || $time == 0) cmd_valid && line_nak |-> $past(
      state_discard
  ) && $past(
      gap_quiet_ticks >= 16'(IdleGapTicks)
  ))
  else $error("frame_rx: line-error NAK before the idle gap");

  a_gap_gives_nak :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    state_discard && rx_quiet && (gap_quiet_ticks >= 16'(IdleGapTicks)) |=> cmd_valid && line_nak)
  else $error("frame_rx: idle gap ended without its NAK");

  // A frame is abandoned without a line error only after more than
  // InterByteTimeoutBits of ticks without a beat, and then it must be.
  a_timeout_after_quiet :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    in_frame && !rx_valid ##1 state_discard |-> $past(
      beat_ticks > 16'(TimeoutTicks)
  ))
  else $error("frame_rx: frame abandoned before the inter-byte timeout");

  a_timeout_taken :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    in_frame && !rx_valid && (beat_ticks > 16'(TimeoutTicks)) |=> state_discard)
  else $error("frame_rx: inter-byte timeout not taken");

  a_line_nak_sequence_zero :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && line_nak |-> cmd_sequence_number == '0)
  else $error("frame_rx: line-error NAK with a SEQ");

  a_ack_length_legal :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && (cmd_error == StatusAck) |-> length_is_legal(
      cmd_command, cmd_length
  ))
  else $error("frame_rx: ACK with an illegal length");

  a_ack_crc_matches :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && (cmd_error == StatusAck) |-> cmd_crc == crc_value)
  else $error("frame_rx: ACK with a CRC that does not match");

  a_bad_crc_differs :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && (cmd_error == NakBadCrc) |-> cmd_crc != crc_value)
  else $error("frame_rx: bad-CRC NAK with a matching CRC");

  a_payload_index_bound :
  assert property (@(posedge clk) disable iff (rst || $time == 0) state_payload |-> payload_index <= last_index)
  else $error("frame_rx: payload index past LEN");

  // Payload ownership: the buffer is cmd_exec's while it holds it.
  a_payload_stable_held :
  assert property (@(posedge clk) disable iff (rst || $time == 0) payload_hold |=> $stable(
      cmd_payload
  ))
  else $error("frame_rx: payload buffer written while cmd_exec holds it");

  a_held_frame_busy :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && !line_nak && held_in_frame |-> cmd_error == NakBusy)
  else $error("frame_rx: frame with a payload byte dropped under the hold not answered NakBusy");

  a_busy_only_held :
  assert property (@(posedge clk) disable iff (rst || $time == 0)
    cmd_valid && (cmd_error == NakBusy) |-> held_in_frame)
  else $error("frame_rx: NakBusy descriptor without a payload byte under the hold");

  c_ack :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && (cmd_error == StatusAck));
  c_bad_crc :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && (cmd_error == NakBadCrc));
  c_timeout :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && (cmd_error == NakTimeout));
  c_break :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && (cmd_error == NakBreak));
  c_held_busy :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && (cmd_error == NakBusy));

endmodule

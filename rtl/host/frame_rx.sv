// frame_rx: request receiver. Hunts SOF, takes CMD, SEQ, LEN, the payload
// and the CRC, checks CRC, then command, then length, and hands cmd_exec one
// descriptor per frame or line error on cmd_if, valid for one clock only. An
// overrun beat is an ordinary byte; a payload byte that comes while cmd_exec
// holds the buffer is not stored, and its frame is answered NakBusy.
module frame_rx
  import overseer_pkg::*;
(
    input logic             clk,
    input logic             rst,
          baud_tick_if.sink baud,
          uart_rx_if.sink   rx_in,
          cmd_if.source     cmd_out
);

  // One tick counter serves both timers, which never run at once. In a frame
  // it counts ticks since the last beat (inter-byte timeout); in DISCARD it
  // counts ticks with the receiver quiet (idle gap) and restarts at the
  // error. It saturates one past the timeout, so "more than
  // InterByteTimeoutBits" is a single compare.
  localparam int unsigned TimeoutTicks = InterByteTimeoutBits * OversampleRate;
  localparam int unsigned IdleGapTicks = IdleGapBits * OversampleRate;
  localparam int unsigned GapWidth = $clog2(TimeoutTicks + 2);
  localparam logic [GapWidth-1:0] GapTimeout = GapWidth'(TimeoutTicks + 1);
  localparam logic [GapWidth-1:0] GapIdle = GapWidth'(IdleGapTicks);
  localparam int unsigned CountWidth = 8;  // LEN is a full byte on the line

  typedef enum logic [2:0] {
    RX_HUNT,
    RX_COMMAND,
    RX_SEQUENCE,
    RX_LENGTH,
    RX_PAYLOAD,
    RX_CRC_HI,
    RX_CRC_LO,
    RX_DISCARD
  } rx_state_e;

  rx_state_e                        state;
  logic                             beat;
  logic                             line_error;
  logic                             char_beat;
  logic                             in_frame;
  logic                             rx_quiet;
  logic                             gap_restart;
  logic      [   GapWidth-1:0]      gap_ticks;
  logic                             timeout_due;
  logic                             idle_gap_done;
  logic                             unused_overrun;

  logic      [            7:0]      abort_code;
  logic      [            7:0]      command_q;
  logic      [            7:0]      sequence_q;
  logic      [LengthWidth-1:0]      frame_length;
  logic      [ CountWidth-1:0]      payload_index;
  logic      [ CountWidth-1:0]      last_index;
  logic      [ MaxPayload-1:0][7:0] payload_q;
  logic      [ CountWidth-1:0]      expected_length;
  logic                             length_ranged;
  logic                             command_known;
  logic                             length_legal;
  logic                             length_ok;
  logic      [            7:0]      crc_hi_q;
  logic      [           15:0]      crc_received;
  logic      [           15:0]      crc_value;
  logic                             crc_clear;
  logic                             crc_enable;
  logic      [            7:0]      verdict;
  logic                             valid_q;
  logic      [            7:0]      error_q;
  logic                             unused_ready;
  logic                             payload_write;
  logic                             payload_held;  // a payload byte came while held

  // frame_rx always keeps up: one beat a clock at most, processed at once.
  assign rx_in.ready = 1'b1;
  // A descriptor is offered for one clock; one that finds cmd_exec not ready
  // is dropped, so ready does not steer this unit.
  assign unused_ready = cmd_out.ready;

  assign beat = rx_in.valid;
  assign line_error = beat && (rx_in.framing_error || rx_in.line_break);
  assign char_beat = beat && !rx_in.framing_error && !rx_in.line_break;
  assign unused_overrun = rx_in.overrun;
  assign in_frame = (state != RX_HUNT) && (state != RX_DISCARD);
  assign rx_quiet = !rx_in.line_active && !rx_in.valid;
  assign timeout_due = in_frame && !beat && (gap_ticks == GapTimeout);
  assign idle_gap_done = (state == RX_DISCARD) && rx_quiet && (gap_ticks >= GapIdle);

  // Restart on every beat, on entering DISCARD, and in DISCARD while the
  // receiver is busy.
  assign gap_restart = beat || timeout_due || ((state == RX_DISCARD) && !rx_quiet);

  always_ff @(posedge clk) begin
    if (rst || gap_restart) begin
      gap_ticks <= '0;
    end else if (baud.tick && (gap_ticks != GapTimeout)) begin
      gap_ticks <= gap_ticks + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC over CMD..PAYLOAD
  // ---------------------------------------------------------------------------
  assign crc_clear  = char_beat && (state == RX_HUNT) && (rx_in.data == SofRequest);
  assign crc_enable = char_beat && (state inside {RX_COMMAND, RX_SEQUENCE, RX_LENGTH, RX_PAYLOAD});

  crc16 u_crc (
      .clk    (clk),
      .rst    (rst),
      .clear  (crc_clear),
      .enable (crc_enable),
      .data_in(rx_in.data),
      .crc_out(crc_value)
  );

  // Length rule per command, looked up at the CMD byte so that the LEN byte
  // needs only one compare.
  always_comb begin
    length_ok = 1'b0;
    if (length_ranged) begin
      length_ok = (rx_in.data >= 8'(LenProgWriteMin)) && (rx_in.data <= 8'(LenProgWriteMax))
          && !rx_in.data[0];
    end else begin
      length_ok = (rx_in.data == expected_length);
    end
  end

  // Check order: CRC, then command, then length.
  always_comb begin
    if ({crc_hi_q, rx_in.data} != crc_value) begin
      verdict = NakBadCrc;
    end else if (!command_known) begin
      verdict = NakUnknownCommand;
    end else if (!length_legal) begin
      verdict = NakBadLength;
    end else begin
      verdict = StatusAck;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state machine and descriptor fields
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      state           <= RX_HUNT;
      valid_q         <= 1'b0;
      error_q         <= StatusAck;
      abort_code      <= NakFramingError;
      command_q       <= '0;
      sequence_q      <= '0;
      frame_length    <= '0;
      payload_index   <= '0;
      last_index      <= '0;
      expected_length <= '0;
      length_ranged   <= 1'b0;
      command_known   <= 1'b0;
      length_legal    <= 1'b0;
      crc_hi_q        <= '0;
      crc_received    <= '0;
    end else begin
      valid_q <= 1'b0;
      if ((state != RX_DISCARD) && line_error) begin
        // The frame in progress (if any) is abandoned; its NAK waits for the
        // idle gap and carries SEQ 0.
        state      <= RX_DISCARD;
        abort_code <= rx_in.line_break ? NakBreak : NakFramingError;
        sequence_q <= '0;
      end else if (timeout_due) begin
        state      <= RX_DISCARD;
        abort_code <= NakTimeout;
        sequence_q <= '0;
      end else begin
        unique case (state)
          RX_HUNT: begin
            if (crc_clear) begin
              state <= RX_COMMAND;
            end
          end
          RX_COMMAND: begin
            if (char_beat) begin
              command_q     <= rx_in.data;
              command_known <= 1'b1;
              length_ranged <= 1'b0;
              unique case (rx_in.data)
                CmdInfo, CmdHalt, CmdRun, CmdStep, CmdResetCore, CmdStatus: begin
                  expected_length <= CountWidth'(LenNone);
                end
                CmdRegRead:   expected_length <= CountWidth'(LenRegRead);
                CmdRegWrite:  expected_length <= CountWidth'(LenRegWrite);
                CmdProgRead:  expected_length <= CountWidth'(LenProgRead);
                CmdMmioRead:  expected_length <= CountWidth'(LenMmioRead);
                CmdMmioWrite: expected_length <= CountWidth'(LenMmioWrite);
                CmdProgWrite: begin
                  expected_length <= CountWidth'(LenProgWriteMin);
                  length_ranged   <= 1'b1;
                end
                default: begin
                  expected_length <= CountWidth'(LenNone);
                  command_known   <= 1'b0;
                end
              endcase
              state <= RX_SEQUENCE;
            end
          end
          RX_SEQUENCE: begin
            if (char_beat) begin
              sequence_q <= rx_in.data;
              state      <= RX_LENGTH;
            end
          end
          RX_LENGTH: begin
            if (char_beat) begin
              frame_length  <= rx_in.data[LengthWidth-1:0];
              last_index    <= rx_in.data - 1'b1;
              payload_index <= '0;
              length_legal  <= length_ok;
              state         <= (rx_in.data == '0) ? RX_CRC_HI : RX_PAYLOAD;
            end
          end
          RX_PAYLOAD: begin
            if (char_beat) begin
              payload_index <= payload_index + 1'b1;
              if (payload_index == last_index) begin
                state <= RX_CRC_HI;
              end
            end
          end
          RX_CRC_HI: begin
            if (char_beat) begin
              crc_hi_q <= rx_in.data;
              state    <= RX_CRC_LO;
            end
          end
          RX_CRC_LO: begin
            if (char_beat) begin
              // Presented the clock after the last byte's beat, so a HALT
              // reaches cmd_exec with one clock of latency.
              crc_received <= {crc_hi_q, rx_in.data};
              // A byte dropped under the hold makes a well-formed frame
              // unusable: it came while the previous frame was still
              // executing. Busy comes after the frame checks, as in the
              // specification's check order.
              error_q      <= (payload_held && (verdict == StatusAck)) ? NakBusy : verdict;
              valid_q      <= 1'b1;
              state        <= RX_HUNT;
            end
          end
          RX_DISCARD: begin
            if (idle_gap_done) begin
              error_q <= abort_code;
              valid_q <= 1'b1;
              state   <= RX_HUNT;
            end
          end
          default: state <= RX_HUNT;
        endcase
      end
    end
  end

  // Payload bytes beyond MaxPayload are counted and CRC'd but not stored, and
  // so is every payload byte while cmd_exec holds the buffer. Data only, so
  // not reset; cmd_exec reads no more than LEN bytes.
  assign payload_write = char_beat && (state == RX_PAYLOAD) && !cmd_out.payload_hold;

  always_ff @(posedge clk) begin
    for (int byte_index = 0; byte_index < MaxPayload; byte_index++) begin
      if (payload_write && (payload_index == CountWidth'(byte_index))) begin
        payload_q[byte_index] <= rx_in.data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || crc_clear) begin
      payload_held <= 1'b0;
    end else if (char_beat && (state == RX_PAYLOAD) && cmd_out.payload_hold) begin
      payload_held <= 1'b1;
    end
  end

  // Header fields hold from the valid clock until the next frame's bytes
  // arrive; the payload also while cmd_exec holds it.
  assign cmd_out.valid           = valid_q;
  assign cmd_out.error           = error_q;
  assign cmd_out.command         = command_q;
  assign cmd_out.sequence_number = sequence_q;
  assign cmd_out.length          = frame_length;
  assign cmd_out.payload         = payload_q;
  assign cmd_out.crc             = crc_received;

endmodule

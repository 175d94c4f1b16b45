// cmd_if: one received frame from frame_rx to cmd_exec, after the CRC check.
// error = StatusAck for a well-formed frame, otherwise the frame-level NAK
// code (bad CRC, framing error, break, unknown command, bad length, timeout).
// cmd_exec owns the payload buffer while payload_hold is 1: frame_rx writes
// nothing into it then (a frame whose payload byte arrives meanwhile is
// answered NakBusy).
interface cmd_if;
  import overseer_pkg::*;

  logic                        valid;
  logic                        ready;
  logic [            7:0]      error;
  logic [            7:0]      command;
  logic [            7:0]      sequence_number;
  logic [LengthWidth-1:0]      length;
  logic [ MaxPayload-1:0][7:0] payload;  // payload[0] is the first byte after LEN
  logic [           15:0]      crc;  // the frame's CRC, for retransmission detection
  logic                        payload_hold;  // cmd_exec still reads the payload

  modport source(
      output valid,
      output error,
      output command,
      output sequence_number,
      output length,
      output payload,
      output crc,
      input ready,
      input payload_hold
  );
  modport sink(
      input valid,
      input error,
      input command,
      input sequence_number,
      input length,
      input payload,
      input crc,
      output ready,
      output payload_hold
  );
endinterface

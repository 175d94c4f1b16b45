// rsp_if: one response from cmd_exec to frame_tx. A header beat
// (hdr_valid/hdr_ready) gives STATUS, SEQ and LEN; then exactly LEN payload
// bytes follow on the byte beat (byte_valid/byte_ready).
interface rsp_if;
  import overseer_pkg::*;

  logic                   hdr_valid;
  logic                   hdr_ready;
  logic [            7:0] status;
  logic [            7:0] sequence_number;
  logic [LengthWidth-1:0] length;
  logic                   byte_valid;
  logic                   byte_ready;
  logic [            7:0] byte_data;
  logic                   idle;  // the last CRC byte of every response is handed to uart_tx

  modport source(
      output hdr_valid,
      output status,
      output sequence_number,
      output length,
      output byte_valid,
      output byte_data,
      input hdr_ready,
      input byte_ready,
      input idle
  );
  modport sink(
      input hdr_valid,
      input status,
      input sequence_number,
      input length,
      input byte_valid,
      input byte_data,
      output hdr_ready,
      output byte_ready,
      output idle
  );
endinterface

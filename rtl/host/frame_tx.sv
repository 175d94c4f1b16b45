// frame_tx: response transmitter. Takes one header beat from cmd_exec, sends
// 5A, STATUS, SEQ, LEN, exactly LEN payload bytes pulled from rsp_if, then the
// CRC over STATUS..PAYLOAD. One response at a time; the next header is taken
// only after tx_out has accepted the last CRC byte.
module frame_tx
  import overseer_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          rsp_if.sink           rsp_in,
          byte_stream_if.source tx_out
);

  // Named by the byte that the state loads next into the output register.
  typedef enum logic [3:0] {
    TX_IDLE,
    TX_SOF,
    TX_STATUS,
    TX_SEQUENCE,
    TX_LENGTH,
    TX_PAYLOAD,
    TX_CRC_HI,
    TX_CRC_LO,
    TX_DRAIN
  } tx_state_e;

  tx_state_e                   state;
  logic      [            7:0] status_q;
  logic      [            7:0] sequence_q;
  logic      [LengthWidth-1:0] length_q;
  logic      [LengthWidth-1:0] remaining;
  logic                        header_beat;
  logic                        load_slot;
  logic                        load;
  logic      [            7:0] next_byte;
  logic                        out_valid;
  logic      [            7:0] out_data;
  logic      [           15:0] crc_value;
  logic                        crc_enable;

  // The output byte is a register that is loaded only when empty: no path
  // from tx_out.ready back to rsp_in, at the cost of one idle clock a byte.
  assign header_beat = rsp_in.hdr_valid && (state == TX_IDLE);
  assign load_slot = !out_valid && (state != TX_IDLE) && (state != TX_DRAIN);
  assign load = load_slot && ((state != TX_PAYLOAD) || rsp_in.byte_valid);

  assign rsp_in.hdr_ready = (state == TX_IDLE);
  assign rsp_in.idle = (state == TX_IDLE);
  assign rsp_in.byte_ready = (state == TX_PAYLOAD) && !out_valid;

  always_comb begin
    unique case (state)
      TX_SOF:      next_byte = SofResponse;
      TX_STATUS:   next_byte = status_q;
      TX_SEQUENCE: next_byte = sequence_q;
      TX_LENGTH:   next_byte = 8'(length_q);
      TX_PAYLOAD:  next_byte = rsp_in.byte_data;
      TX_CRC_HI:   next_byte = crc_value[15:8];
      TX_CRC_LO:   next_byte = crc_value[7:0];
      default:     next_byte = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // CRC over STATUS..PAYLOAD, updated as each byte is loaded
  // ---------------------------------------------------------------------------
  assign crc_enable = load && (state inside {TX_STATUS, TX_SEQUENCE, TX_LENGTH, TX_PAYLOAD});

  crc16 u_crc (
      .clk    (clk),
      .rst    (rst),
      .clear  (header_beat),
      .enable (crc_enable),
      .data_in(next_byte),
      .crc_out(crc_value)
  );

  // ---------------------------------------------------------------------------
  // Response sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      state      <= TX_IDLE;
      status_q   <= '0;
      sequence_q <= '0;
      length_q   <= '0;
      remaining  <= '0;
    end else begin
      unique case (state)
        TX_IDLE: begin
          if (header_beat) begin
            status_q   <= rsp_in.status;
            sequence_q <= rsp_in.sequence_number;
            length_q   <= rsp_in.length;
            remaining  <= rsp_in.length;
            state      <= TX_SOF;
          end
        end
        TX_SOF: begin
          if (load) begin
            state <= TX_STATUS;
          end
        end
        TX_STATUS: begin
          if (load) begin
            state <= TX_SEQUENCE;
          end
        end
        TX_SEQUENCE: begin
          if (load) begin
            state <= TX_LENGTH;
          end
        end
        TX_LENGTH: begin
          if (load) begin
            state <= (length_q == '0) ? TX_CRC_HI : TX_PAYLOAD;
          end
        end
        TX_PAYLOAD: begin
          if (load) begin
            remaining <= remaining - 1'b1;
            if (remaining == LengthWidth'(1)) begin
              state <= TX_CRC_HI;
            end
          end
        end
        TX_CRC_HI: begin
          if (load) begin
            state <= TX_CRC_LO;
          end
        end
        TX_CRC_LO: begin
          if (load) begin
            state <= TX_DRAIN;
          end
        end
        TX_DRAIN: begin
          // idle rises only once the last CRC byte has been accepted.
          if (tx_out.ready) begin
            state <= TX_IDLE;
          end
        end
        default: state <= TX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else if (load) begin
      out_valid <= 1'b1;
      out_data  <= next_byte;
    end else if (tx_out.ready) begin
      out_valid <= 1'b0;
    end
  end

  assign tx_out.valid = out_valid;
  assign tx_out.data  = out_data;

endmodule

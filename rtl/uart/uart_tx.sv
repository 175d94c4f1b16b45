// uart_tx: 8N1 transmitter: start bit, eight data bits LSB first, stop bit,
// each 16 baud ticks. The line is a flop, high in reset and while idle.
module uart_tx
  import overseer_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
           baud_tick_if.sink   baud,
           byte_stream_if.sink tx_in,
    output logic               tx_line
);

  // Every bit starts on a tick, so each one is exactly 16 ticks long. A byte
  // is taken while idle or during the last tick of the stop bit; it waits in
  // the shift register, which is empty by then, and its start bit begins on
  // the next tick, so back-to-back bytes follow each other without a gap.
  // A byte taken in the clock of that tick starts at once.

  localparam int unsigned TickCountWidth = $clog2(OversampleRate);
  localparam int unsigned DataBits = 8;
  localparam int unsigned BitCountWidth = $clog2(DataBits);

  localparam logic [TickCountWidth-1:0] TickLast = TickCountWidth'(OversampleRate - 1);
  localparam logic [BitCountWidth-1:0] BitCountLast = BitCountWidth'(DataBits - 1);

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_START,
    TX_DATA,
    TX_STOP
  } tx_state_e;

  tx_state_e                      state_q;
  logic      [TickCountWidth-1:0] tick_count_q;  // ticks elapsed in the current bit
  logic      [ BitCountWidth-1:0] bit_count_q;
  logic      [      DataBits-1:0] shift_q;
  logic                           loaded_q;  // shift_q holds a byte not yet started
  logic                           line_q;

  logic                           bit_end;
  logic                           accept;

  assign bit_end = baud.tick && (tick_count_q == TickLast);
  assign tx_in.ready = !loaded_q &&
      ((state_q == TX_IDLE) || ((state_q == TX_STOP) && (tick_count_q == TickLast)));
  assign accept = tx_in.valid && tx_in.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q      <= TX_IDLE;
      tick_count_q <= '0;
      bit_count_q  <= '0;
      shift_q      <= '0;
      loaded_q     <= 1'b0;
      line_q       <= 1'b1;
    end else begin
      if (accept) begin
        shift_q  <= tx_in.data;
        loaded_q <= 1'b1;
      end
      if (baud.tick) begin
        tick_count_q <= tick_count_q + 1'b1;
      end
      unique case (state_q)
        TX_IDLE: begin
          if (baud.tick) begin
            tick_count_q <= '0;
            if (loaded_q || accept) begin
              state_q  <= TX_START;
              loaded_q <= 1'b0;
              line_q   <= 1'b0;
            end
          end
        end
        TX_START: begin
          if (bit_end) begin
            state_q     <= TX_DATA;
            bit_count_q <= '0;
            line_q      <= shift_q[0];
            shift_q     <= shift_q >> 1;
          end
        end
        TX_DATA: begin
          if (bit_end) begin
            if (bit_count_q == BitCountLast) begin
              state_q <= TX_STOP;
              line_q  <= 1'b1;
            end else begin
              bit_count_q <= bit_count_q + 1'b1;
              line_q      <= shift_q[0];
              shift_q     <= shift_q >> 1;
            end
          end
        end
        TX_STOP: begin
          if (bit_end) begin
            if (loaded_q || accept) begin
              state_q  <= TX_START;
              loaded_q <= 1'b0;
              line_q   <= 1'b0;
            end else begin
              state_q <= TX_IDLE;
            end
          end
        end
        default: begin
          state_q <= TX_IDLE;
          line_q  <= 1'b1;
        end
      endcase
    end
  end

  assign tx_line = line_q;

endmodule

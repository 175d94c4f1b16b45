// uart_tx_checker: sink-side handshake of the transmitter, idle-high line,
// and every character on the line equal to the byte taken, bit by bit.
// A clock edge at time 0, before reset is applied, is never checked.
module uart_tx_checker (
    input logic       clk,
    input logic       rst,
    input logic       tick,
    input logic       valid,
    input logic       ready,
    input logic [7:0] data,
    input logic       tx_line,
    input logic       state_idle,
    input logic       loaded
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int unsigned TicksPerBit = 16;
  localparam int unsigned CharBits = 10;  // start, 8 data, stop
  localparam int unsigned CharTicks = TicksPerBit * CharBits;

  // The byte stream source holds its offer until it is taken.
  a_source_holds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && !ready |=> valid && $stable(
      data
  ))
  else $error("tx byte offer changed or withdrawn before ready");

  // One byte at a time: a taken byte blocks the next until its start bit.
  a_one_byte_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && ready |=> !ready)
  else $error("tx ready again before the taken byte started");

  a_no_ready_while_loaded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) loaded |-> !ready)
  else $error("tx ready while a byte is waiting");

  a_line_high_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> tx_line)
  else $error("tx line low in reset");

  a_line_high_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_idle |-> tx_line)
  else $error("tx line low while idle");

  // Bit boundaries sit on ticks: the line moves only the clock after a tick.
  a_line_moves_on_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) && !$past(
      tick
  ) |-> $stable(
      tx_line
  ))
  else $error("tx line changed away from a baud tick");

  // Independent decode of the line: from each start edge, count ticks and
  // compare the line at every bit's mid-point with the byte that was taken.
  logic        [CharBits-1:0] expected_char_q;
  logic        [CharBits-1:0] sending_char_q;
  logic                       expected_valid_q;
  logic                       decoding_q;
  int unsigned                char_tick_q;
  logic                       line_prev_q;
  logic                       start_edge;
  logic                       mid_bit;
  logic                       expected_bit;

  assign start_edge = line_prev_q && !tx_line && !decoding_q;
  assign mid_bit = decoding_q && tick && ((char_tick_q % TicksPerBit) == (TicksPerBit / 2));
  assign expected_bit = sending_char_q[char_tick_q/TicksPerBit];

  always_ff @(posedge clk) begin
    if (rst) begin
      expected_char_q  <= '0;
      sending_char_q   <= '0;
      expected_valid_q <= 1'b0;
      decoding_q       <= 1'b0;
      char_tick_q      <= 0;
      line_prev_q      <= 1'b1;
    end else begin
      line_prev_q <= tx_line;
      if (valid && ready) begin
        expected_char_q  <= {1'b1, data, 1'b0};
        expected_valid_q <= 1'b1;
      end
      if (start_edge) begin
        sending_char_q   <= expected_char_q;
        expected_valid_q <= 1'b0;
        decoding_q       <= 1'b1;
        char_tick_q      <= 0;
      end else if (decoding_q && tick) begin
        char_tick_q <= char_tick_q + 1;
        if (char_tick_q == CharTicks - 1) begin
          decoding_q <= 1'b0;
        end
      end
    end
  end

  a_start_for_taken_byte :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) start_edge |-> expected_valid_q)
  else $error("tx start bit without a byte taken");

  a_char_bits :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) mid_bit |-> tx_line == expected_bit)
  else $error("tx line differs from the byte taken");

  a_stop_bit_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      decoding_q && tick && (char_tick_q == CharTicks - 1) |-> tx_line)
  else $error("tx stop bit shorter than 16 ticks");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) start_edge && $past(decoding_q));

endmodule

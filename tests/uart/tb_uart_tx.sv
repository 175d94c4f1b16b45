// tb_uart_tx: flat-port harness for uart_tx with its baud_gen; also serves the
// baud_gen benches, which observe the tick.
module tb_uart_tx #(
    parameter int unsigned BAUD_DIV = 20
) (
    input  logic       clk,
    input  logic       rst,
    input  logic       tx_valid,
    input  logic [7:0] tx_data,
    output logic       tx_ready,
    output logic       tx_line,
    output logic       baud_tick,
    output logic [9:0] baud_div    // the divisor this harness was built with
);

  baud_tick_if baud ();
  byte_stream_if tx_bytes ();

  baud_gen #(
      .BAUD_DIV(BAUD_DIV)
  ) u_baud_gen (
      .clk     (clk),
      .rst     (rst),
      .tick_out(baud)
  );

  uart_tx u_uart_tx (
      .clk    (clk),
      .rst    (rst),
      .baud   (baud),
      .tx_in  (tx_bytes),
      .tx_line(tx_line)
  );

  assign tx_bytes.valid = tx_valid;
  assign tx_bytes.data  = tx_data;
  assign tx_ready       = tx_bytes.ready;
  assign baud_div       = 10'(BAUD_DIV);
  assign baud_tick      = baud.tick;

endmodule

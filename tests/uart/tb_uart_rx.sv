// tb_uart_rx: flat-port harness for uart_rx with its baud_gen; the line is the
// host's transmit line XORed with a glitch overlay, as on the top-level harness.
module tb_uart_rx #(
    parameter int unsigned BAUD_DIV = 20
) (
    input  logic       clk,
    input  logic       rst,
    input  logic       host_txd,
    input  logic       line_glitch,
    input  logic       rx_ready,
    output logic       rx_valid,
    output logic [7:0] rx_data,
    output logic       rx_framing_error,
    output logic       rx_line_break,
    output logic       rx_overrun,
    output logic       rx_line_active,
    output logic       baud_tick,
    output logic [9:0] baud_div           // the divisor this harness was built with
);

  baud_tick_if baud ();
  uart_rx_if rx_bytes ();

  baud_gen #(
      .BAUD_DIV(BAUD_DIV)
  ) u_baud_gen (
      .clk     (clk),
      .rst     (rst),
      .tick_out(baud)
  );

  uart_rx u_uart_rx (
      .clk    (clk),
      .rst    (rst),
      .rx_line(host_txd ^ line_glitch),
      .baud   (baud),
      .rx_out (rx_bytes)
  );

  assign rx_bytes.ready   = rx_ready;
  assign rx_valid         = rx_bytes.valid;
  assign rx_data          = rx_bytes.data;
  assign rx_framing_error = rx_bytes.framing_error;
  assign rx_line_break    = rx_bytes.line_break;
  assign rx_overrun       = rx_bytes.overrun;
  assign rx_line_active   = rx_bytes.line_active;
  assign baud_div         = 10'(BAUD_DIV);
  assign baud_tick        = baud.tick;

endmodule

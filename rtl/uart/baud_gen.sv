// baud_gen: the 16x oversampling tick shared by the receiver, the transmitter
// and the frame receiver's timers: one clock high every BAUD_DIV clocks.
module baud_gen
  import overseer_pkg::*;
#(
    parameter int unsigned BAUD_DIV = 20  // clocks per tick: 36.864 MHz / (16 x 115200)
) (
    input logic               clk,
    input logic               rst,
          baud_tick_if.source tick_out
);

  if (BAUD_DIV < BaudDivMin || BAUD_DIV > BaudDivMax) begin : g_bad_baud_div
    $error("BAUD_DIV must be %0d..%0d", BaudDivMin, BaudDivMax);
  end

  localparam logic [BaudDivWidth-1:0] CountReload = BaudDivWidth'(BAUD_DIV - 1);

  // A down-counter with a registered tick: the tick is a flop output, so its
  // fan-out to three units adds no logic in front of their flops.
  logic [BaudDivWidth-1:0] count_q;
  logic                    tick_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= CountReload;
      tick_q  <= 1'b0;
    end else if (count_q == '0) begin
      count_q <= CountReload;
      tick_q  <= 1'b1;
    end else begin
      count_q <= count_q - 1'b1;
      tick_q  <= 1'b0;
    end
  end

  assign tick_out.tick = tick_q;

endmodule

// baud_gen_checker: the tick is one clock wide and comes exactly every
// BAUD_DIV clocks; the first one is seen BAUD_DIV clocks after reset release.
// A clock edge at time 0, before reset is applied, is never checked.
module baud_gen_checker
  import overseer_pkg::*;
#(
    parameter int unsigned BAUD_DIV = 20
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    tick,
    input logic [BaudDivWidth-1:0] count
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_tick_period :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    tick |=> (!tick) [* (BAUD_DIV - 1)] ##1 tick)
  else $error("baud tick period is not BAUD_DIV clocks");

  // The tick is a flop output: the first clock out of reset and the next
  // BAUD_DIV - 1 are without it.
  a_first_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $fell(
      rst
  ) |-> (!tick) [* BAUD_DIV] ##1 tick)
  else $error("first baud tick not BAUD_DIV clocks after reset");

  a_count_range :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 32'(count) < BAUD_DIV)
  else $error("baud counter out of range");

endmodule

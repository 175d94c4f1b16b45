// dualch_timebase: the shared prescaler of overseer_dualch, a 16-bit
// down-counter that makes a tick every PRESCALE + 1 clocks.
module dualch_timebase
  import dualch_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
          dualch_timebase_if.timebase link
);

  logic [PrescaleWidth-1:0] prescale_count_q;

  // Reloaded at each tick: a new period applies from the next reload, so a
  // write never shortens or stretches the running one. 0 after reset, so the
  // first clock after reset is a tick clock.
  assign link.tick = (prescale_count_q == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      prescale_count_q <= '0;
    end else if (link.tick) begin
      prescale_count_q <= link.prescale;
    end else begin
      prescale_count_q <= prescale_count_q - 1'b1;
    end
  end

endmodule

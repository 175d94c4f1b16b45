// icap_timebase: the shared prescaler (a tick every PRESCALE + 1 clocks) and
// the free-running 32-bit timestamp that counts ticks, with a debug load.
module icap_timebase
  import icap_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
          icap_timebase_if.timebase link
);

  logic [PrescaleWidth-1:0] prescale_count_q;
  logic [    TimeWidth-1:0] time_q;

  // A down-counter reloaded at each tick: a new period applies from the next
  // reload, so a write never shortens or stretches the running one.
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

  // The debug load wins over the increment of its edge; the prescaler runs on.
  always_ff @(posedge clk) begin
    if (rst) begin
      time_q <= '0;
    end else if (link.time_load) begin
      time_q <= link.time_set;
    end else if (link.tick) begin
      time_q <= time_q + 1'b1;
    end
  end

  assign link.time_value = time_q;

endmodule

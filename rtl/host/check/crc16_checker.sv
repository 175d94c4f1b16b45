// crc16_checker: crc16 clears to CrcInit, holds when idle, and each update
// matches the byte-wise CRC-16/CCITT formula, an implementation independent
// of the unit's bit-serial loop. A clock edge at time 0, before reset is
// applied, is never checked.
module crc16_checker
  import overseer_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input logic        enable,
    input logic [ 7:0] data_in,
    input logic [15:0] crc_out
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  function automatic logic [15:0] crc_byte_update(input logic [15:0] crc, input logic [7:0] data);
    logic [7:0] mixed;
    mixed = crc[15:8] ^ data;
    mixed = mixed ^ (mixed >> 4);
    return {crc[7:0], 8'h00} ^ {mixed[3:0], 12'h000} ^ {3'b000, mixed, 5'b00000} ^ {8'h00, mixed};
  endfunction

  a_reset_value :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> crc_out == CrcInit)
  else $error("crc16: not CrcInit after reset");

  a_clear :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) clear |=> crc_out == CrcInit)
  else $error("crc16: clear did not load CrcInit");

  a_update :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) enable && !clear |=> crc_out == crc_byte_update(
      $past(crc_out), $past(data_in)
  ))
  else $error("crc16: update differs from the byte-wise formula");

  a_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !enable && !clear |=> $stable(
      crc_out
  ))
  else $error("crc16: value changed without clear or enable");

endmodule

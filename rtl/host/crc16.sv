// crc16: CRC-16/CCITT (polynomial CrcPoly, MSB first, no final XOR), one byte
// a clock. clear loads CrcInit and wins over enable in the same clock.
module crc16
  import overseer_pkg::*;
(
    input  logic        clk,
    input  logic        rst,
    input  logic        clear,
    input  logic        enable,
    input  logic [ 7:0] data_in,
    output logic [15:0] crc_out
);

  logic [15:0] crc_value;
  logic [15:0] crc_next;

  // Eight shift steps unrolled: synthesis flattens this into one XOR level
  // per output bit, a few gates deep.
  always_comb begin
    crc_next = crc_value;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (crc_next[15] ^ data_in[bit_index]) begin
        crc_next = {crc_next[14:0], 1'b0} ^ CrcPoly;
      end else begin
        crc_next = {crc_next[14:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      crc_value <= CrcInit;
    end else if (enable) begin
      crc_value <= crc_next;
    end
  end

  assign crc_out = crc_value;

endmodule

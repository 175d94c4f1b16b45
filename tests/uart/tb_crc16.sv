// tb_crc16: flat-port harness for the crc16 leaf.
module tb_crc16 (
    input  logic        clk,
    input  logic        rst,
    input  logic        clear,
    input  logic        enable,
    input  logic [ 7:0] data_in,
    output logic [15:0] crc_out
);

  crc16 u_crc16 (
      .clk    (clk),
      .rst    (rst),
      .clear  (clear),
      .enable (enable),
      .data_in(data_in),
      .crc_out(crc_out)
  );

endmodule

// check_start: when a bound checker starts checking: from the second clk edge
// after the first edge with rst = 1. The reset is a flop with no reset of its
// own, random until its first edge, so before that the flops (and the past
// values a check reads) may hold their initial values.
module check_start (
    input  logic clk,
    input  logic rst,
    output bit   started
);

  bit reset_seen;
  initial begin
    reset_seen = 1'b0;
    started    = 1'b0;
  end
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(posedge clk) started <= reset_seen;

endmodule

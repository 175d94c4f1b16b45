// formal_reset: the reset rule of the sequencer's proof harnesses. The first
// clock is a reset clock; checks_on marks every later clock that is not one.
module formal_reset (
    input  logic clk,
    input  logic rst,
    output logic first,     // the first clock of a trace
    output logic checks_on
);

  logic first_q = 1'b1;
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (rst) reset_seen_q <= 1'b1;
  end

  always_comb if (first_q) assume (rst);

  assign first     = first_q;
  assign checks_on = reset_seen_q && !rst;

endmodule

// rom_scrub_pass_state_props: from any initial state and with every input free (reset
// included), state_q holds a named pass state after the first clock edge.
module rom_scrub_pass_state_props
  import rom_scrub_pkg::*;
(
    input logic        clk,
    input pass_state_e state_q
);

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      a_pass_state_named :
      assert ((state_q == PassIdle) || (state_q == PassRun) || (state_q == PassGap));
    end
  end

endmodule

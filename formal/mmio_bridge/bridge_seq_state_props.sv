// bridge_seq_state_props: after the first clock (a reset clock), state_q holds one of
// the six named states in every clock, so the state case's default arm never runs.
module bridge_seq_state_props
  import mmio_bridge_pkg::*;
(
    input logic          clk,
    input logic          rst,
    input bridge_state_e state_q
);

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      a_state_named :
      assert ((state_q == StateIdle) || (state_q == StateIssue) || (state_q == StateDataStrobe)
          || (state_q == StateDataWait) || (state_q == StateStatusStrobe)
          || (state_q == StateStatusWait));
    end
  end

endmodule

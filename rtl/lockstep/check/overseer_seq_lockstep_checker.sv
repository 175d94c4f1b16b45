// overseer_seq_lockstep_checker: the shadow copy sees, DELAY clocks later,
// exactly the inputs and the reset input that the master saw. The delay
// lines are not reset, so the check starts once they have been filled.
module overseer_seq_lockstep_checker
  import seq_lockstep_pkg::*;
#(
    parameter int unsigned DELAY = 2
) (
    input logic        clk,
    input logic        pair_rst_n,
    input logic        shadow_rst_n,
    input seq_inputs_t master_in,
    input seq_inputs_t shadow_in
);

  bit [4:0] edges_seen;
  bit       filled;

  initial edges_seen = '0;

  always @(posedge clk) begin
    if (edges_seen != 5'h1F) begin
      edges_seen <= edges_seen + 1'b1;
    end
  end

  assign filled = edges_seen > 5'(DELAY);

  a_shadow_inputs_delayed :
  assert property (@(posedge clk) disable iff (!filled) shadow_in == $past(master_in, DELAY))
  else $error("overseer_seq_lockstep: shadow inputs are not the master's, DELAY clocks later");

  a_shadow_reset_delayed :
  assert property (@(posedge clk) disable iff (!filled) shadow_rst_n == $past(pair_rst_n, DELAY))
  else $error("overseer_seq_lockstep: shadow reset is not the master's, DELAY clocks later");

  c_shadow_reset_release :
  cover property (@(posedge clk) disable iff (!filled) $rose(shadow_rst_n));

endmodule

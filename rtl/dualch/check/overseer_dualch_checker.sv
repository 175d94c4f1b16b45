// overseer_dualch_checker: each input reaches its filter only through its
// two-flop synchronizer, and a reset drops every release and fault output
// at the first clock edge of the reset. A clock edge before reset is never
// checked.
module overseer_dualch_checker #(
    parameter int unsigned PAIRS = 2
) (
    input logic             clk,
    input logic             rst,
    input logic [PAIRS-1:0] ch_a,
    input logic [PAIRS-1:0] ch_b,
    input logic [PAIRS-1:0] reset_btn,
    input logic [PAIRS-1:0] ch_a_sync,
    input logic [PAIRS-1:0] ch_b_sync,
    input logic [PAIRS-1:0] reset_btn_sync,
    input logic [PAIRS-1:0] pair_release,
    input logic [PAIRS-1:0] pair_fault,
    input logic [PAIRS-1:0] pair_irq
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_input_crossing :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    ##2 {ch_a_sync, ch_b_sync, reset_btn_sync} == $past(
      {ch_a, ch_b, reset_btn}, 2
  ))
  else $error("overseer_dualch: input not through its two-flop synchronizer");

  a_reset_drops_outputs :
  assert property (@(posedge clk) disable iff (!reset_seen)
    rst |=> (pair_release == '0) && (pair_fault == '0) && (pair_irq == '0))
  else $error("overseer_dualch: an output still high after the first clock edge of a reset");

  a_release_fault_exclusive :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    (pair_release & pair_fault) == '0)
  else $error("overseer_dualch: a pair released and faulted at once");

  c_reset_while_released :
  cover property (@(posedge clk) disable iff (!reset_seen) rst && (pair_release != '0));

endmodule

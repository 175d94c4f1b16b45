// overseer_seq_lockstep_checker: the shadow copy sees, DELAY clocks later,
// exactly the inputs that the master saw, and its reset input asserts with the
// master's and releases DELAY clocks after it. The input delay line is not
// reset, so the check starts once it has been filled.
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
  bit [4:0] released_clocks;  // clocks before this one with the master's reset input high
  bit       filled;

  initial begin
    edges_seen = '0;
    released_clocks = '0;
  end

  always @(posedge clk) begin
    if (edges_seen != 5'h1F) begin
      edges_seen <= edges_seen + 1'b1;
    end
    if (!pair_rst_n) begin
      released_clocks <= '0;
    end else if (released_clocks != 5'h1F) begin
      released_clocks <= released_clocks + 1'b1;
    end
  end

  assign filled = edges_seen > 5'(DELAY);

  a_shadow_inputs_delayed :
  assert property (@(posedge clk) disable iff (!filled) shadow_in == $past(master_in, DELAY))
  else $error("overseer_seq_lockstep: shadow inputs are not the master's, DELAY clocks later");

  a_shadow_reset :
  assert property (@(posedge clk) disable iff (!filled)
    shadow_rst_n == (pair_rst_n && (released_clocks >= 5'(DELAY))))
  else
    $error(
        "overseer_seq_lockstep: shadow reset not asserted with the master's or not released DELAY clocks after it"
    );

  c_shadow_reset_release :
  cover property (@(posedge clk) disable iff (!filled) $rose(shadow_rst_n));

endmodule

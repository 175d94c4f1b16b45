// lockstep_selftest_props: the self-test's injection as immediate assertions
// for SymbiYosys, bound into lockstep_selftest: one injected bit in each
// injection clock, inside the group the counter expects, none in any other
// clock, and the counters in range; checked once the reset has been 1 at an
// edge (before that the flops hold their initial values).
module lockstep_selftest_props
  import lockstep_pkg::*;
#(
    parameter int unsigned   GROUPS       = 4,
    parameter group_widths_t GROUP_WIDTHS = DefaultGroupWidths,
    parameter int unsigned   TOTAL_WIDTH  = 32
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      busy_q,
    input logic                      inject_q,
    input logic [GroupIndexBits-1:0] group_q,
    input logic [GroupWidthBits-1:0] bit_q,
    input logic [   TOTAL_WIDTH-1:0] mask,
    input logic [        GROUPS-1:0] expected
);

  logic reset_taken = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_taken <= 1'b1;
    end
  end

  assign checking = reset_taken && !rst;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned Offset = group_offset(GROUP_WIDTHS, g);
    localparam int unsigned Width = int'(GROUP_WIDTHS[g]);
    always_comb begin
      if (checking && busy_q && inject_q && expected[g]) begin
        a_injection_in_group : assert (mask[Offset+:Width] != '0);
      end
    end
  end

  always_comb begin
    if (checking) begin
      if (busy_q) begin
        a_counters_in_range : assert (group_q < GROUPS && bit_q < GROUP_WIDTHS[group_q]);
      end
      if (busy_q && inject_q) begin
        a_one_injection : assert (mask != '0 && (mask & (mask - 1'b1)) == '0);
        a_one_group : assert (expected != '0 && (expected & (expected - 1'b1)) == '0);
      end else begin
        a_no_injection : assert (mask == '0 && expected == '0);
      end
    end
  end

endmodule

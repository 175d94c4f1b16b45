// lockstep_compare: enable rule, per-group compare of the delayed master word
// with the shadow word (with the self-test's forced bit), and the error latch
// with the syndrome of the first mismatch clock.
module lockstep_compare
  import lockstep_pkg::*;
#(
    parameter int unsigned   GROUPS       = 4,
    parameter group_widths_t GROUP_WIDTHS = DefaultGroupWidths,
    parameter int unsigned   DELAY        = 2,
    parameter int unsigned   TOTAL_WIDTH  = 32
) (
    input logic clk,
    input logic rst,  // comparator
    input logic master_rst,  // master side, conditioned
    input logic shadow_rst,  // shadow side, conditioned
    input logic [TOTAL_WIDTH-1:0] master_q,  // master word, DELAY clocks old
    input logic [TOTAL_WIDTH-1:0] shadow_data,  // shadow word of this clock
    lockstep_inject_if.compare inject,
    lockstep_status_if.compare status
);

  localparam int unsigned MasterLag = DELAY;
  localparam int unsigned RunCountWidth = $clog2(MasterLag + 1);

  // Edges at which the comparator and the master have both been out of
  // reset, up to MasterLag: once it reaches MasterLag the delay line holds
  // only master words from after the master's reset.
  logic [RunCountWidth-1:0] run_count_q;
  logic                     shadow_run_q;
  logic                     comparing;
  logic [  TOTAL_WIDTH-1:0] difference;
  logic [       GROUPS-1:0] group_differs;
  logic [       GROUPS-1:0] mismatch;
  logic [       GROUPS-1:0] real_mismatch;
  logic                     error_q;
  logic [       GROUPS-1:0] syndrome_q;

  always_ff @(posedge clk) begin
    if (rst || master_rst) begin
      run_count_q <= '0;
    end else if (run_count_q != RunCountWidth'(MasterLag)) begin
      run_count_q <= run_count_q + 1'b1;
    end
  end

  // The copy of the shadow's reset was 0 at the last edge. It asserts at
  // once, an edge before the shadow's own flops take the reset, so the flag
  // falls before a shadow word in reset reaches the compare; a fall in an
  // edge's window leaves the flag a clock to resolve before ERROR reads it.
  always_ff @(posedge clk) begin
    if (shadow_rst) begin
      shadow_run_q <= 1'b0;
    end else begin
      shadow_run_q <= 1'b1;
    end
  end

  // Flops only, no reset term: the resets assert asynchronously, and ERROR,
  // SYNDROME and the self-test, which the side resets do not reach, must not
  // see the enable change between two edges.
  assign comparing  = shadow_run_q && (run_count_q == RunCountWidth'(MasterLag));

  // The injected bit is forced to 0 on the master side and 1 on the shadow
  // side, so the difference exists whatever the two sides output.
  assign difference = (master_q & ~inject.mask) ^ (shadow_data | inject.mask);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned Offset = group_offset(GROUP_WIDTHS, g);
    localparam int unsigned Width = int'(GROUP_WIDTHS[g]);
    assign group_differs[g] = |difference[Offset+:Width];
  end

  assign mismatch      = comparing ? group_differs : '0;
  // The group under injection cannot report a real difference in that clock.
  assign real_mismatch = mismatch & ~inject.expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      error_q    <= 1'b0;
      syndrome_q <= '0;
    end else if (!error_q && (real_mismatch != '0)) begin
      error_q    <= 1'b1;
      syndrome_q <= real_mismatch;
    end
  end

  assign inject.detected  = mismatch;
  assign inject.comparing = comparing;
  assign status.comparing = comparing;
  assign status.error     = error_q;
  assign status.syndrome  = syndrome_q;

endmodule

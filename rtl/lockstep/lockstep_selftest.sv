// lockstep_selftest: walks one forced difference over every bit of the
// compared word, group by group, and records each injection that the
// comparator did not flag. The expected group comes from the group counter.
// Injection clocks alternate with clean clocks, in which every group is
// compared for real, so a self-test delays a real mismatch by one clock at most.
module lockstep_selftest
  import lockstep_pkg::*;
#(
    parameter int unsigned   GROUPS       = 4,
    parameter group_widths_t GROUP_WIDTHS = DefaultGroupWidths
) (
    input logic                       clk,
    input logic                       rst,
          lockstep_inject_if.selftest inject,
          lockstep_status_if.selftest status
);

  logic                      busy_q;
  logic                      inject_q;  // 1: this busy clock injects, 0: a clean clock
  logic [GroupIndexBits-1:0] group_q;
  logic [GroupWidthBits-1:0] bit_q;
  logic                      done_q;
  logic                      last_fail_q;
  logic                      abort_q;
  logic                      error_q;
  logic [        GROUPS-1:0] syndrome_q;

  logic                      start_accepted;
  logic                      last_bit_of_group;
  logic                      last_group;
  logic [        GROUPS-1:0] expected;
  logic [        GROUPS-1:0] missed;

  assign start_accepted = status.st_start && inject.comparing && !busy_q;
  assign last_bit_of_group = (bit_q == GROUP_WIDTHS[group_q] - 1'b1);
  assign last_group = (group_q == GroupIndexBits'(GROUPS - 1));

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned Offset = group_offset(GROUP_WIDTHS, g);
    localparam int unsigned Width = int'(GROUP_WIDTHS[g]);
    logic this_group;
    assign this_group  = busy_q && inject_q && (group_q == GroupIndexBits'(g));
    assign expected[g] = this_group;
    for (genvar b = 0; b < Width; b++) begin : g_bit
      assign inject.mask[Offset+b] = this_group && (bit_q == GroupWidthBits'(b));
    end
  end

  assign missed = expected & ~inject.detected;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy_q      <= 1'b0;
      inject_q    <= 1'b0;
      group_q     <= '0;
      bit_q       <= '0;
      done_q      <= 1'b0;
      last_fail_q <= 1'b0;
      abort_q     <= 1'b0;
      error_q     <= 1'b0;
      syndrome_q  <= '0;
    end else if (start_accepted) begin
      busy_q      <= 1'b1;
      inject_q    <= 1'b1;
      group_q     <= '0;
      bit_q       <= '0;
      done_q      <= 1'b0;
      last_fail_q <= 1'b0;
      abort_q     <= 1'b0;
    end else if (busy_q) begin
      if (!inject.comparing) begin
        // Not judged: the comparison stopped (a side or the comparator reset).
        busy_q  <= 1'b0;
        abort_q <= 1'b1;
      end else if (inject_q) begin
        if (missed != '0) begin
          syndrome_q  <= syndrome_q | missed;
          last_fail_q <= 1'b1;
          error_q     <= 1'b1;
        end
        inject_q <= 1'b0;
      end else begin
        inject_q <= 1'b1;
        if (last_bit_of_group && last_group) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end else if (last_bit_of_group) begin
          group_q <= group_q + 1'b1;
          bit_q   <= '0;
        end else begin
          bit_q <= bit_q + 1'b1;
        end
      end
    end
  end

  assign inject.expected     = expected;
  assign status.st_busy      = busy_q;
  assign status.st_done      = done_q;
  assign status.st_last_fail = last_fail_q;
  assign status.st_abort     = abort_q;
  assign status.st_error     = error_q;
  assign status.st_syndrome  = syndrome_q;

endmodule

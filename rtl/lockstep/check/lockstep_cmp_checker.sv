// lockstep_cmp_checker: the operands (the master through DELAY clocks, the
// shadow in its own clock), the enable rule, the error latch and its syndrome,
// and the self-test's injection, timing and verdict, as the specification
// states them; COMPARING and the latched status change only at clk edges. The
// first edge, which may come before reset, is not checked.
module lockstep_cmp_checker
  import lockstep_pkg::*;
#(
    parameter int unsigned   GROUPS       = 4,
    parameter group_widths_t GROUP_WIDTHS = DefaultGroupWidths,
    parameter int unsigned   DELAY        = 2,
    parameter int unsigned   TOTAL_WIDTH  = 32
) (
    input logic                   clk,
    input logic                   rst,
    input logic [TOTAL_WIDTH-1:0] master_data,
    input logic [TOTAL_WIDTH-1:0] shadow_data,
    input logic [TOTAL_WIDTH-1:0] master_q,        // the compare's operands
    input logic [TOTAL_WIDTH-1:0] shadow_operand,
    input logic                   master_rst,
    input logic                   shadow_rst,
    input logic                   comparing,
    input logic [TOTAL_WIDTH-1:0] mask,
    input logic [     GROUPS-1:0] expected,
    input logic [     GROUPS-1:0] detected,
    input logic                   error,
    input logic [     GROUPS-1:0] syndrome,
    input logic                   st_start,
    input logic                   st_busy,
    input logic                   st_done,
    input logic                   st_last_fail,
    input logic                   st_abort,
    input logic                   st_error,
    input logic [     GROUPS-1:0] st_syndrome
);

  // Clocks by which the master operand lags master_data; the shadow operand is
  // shadow_data of its own clock.
  localparam int unsigned MasterLag = DELAY;

  // Consecutive edges before this clock at which neither the comparator's nor
  // the master's conditioned reset was 1, and the shadow's at the last edge: the
  // enable rule looks only at resets sampled at edges, so a reset that asserts
  // inside a clock leaves that clock compared.
  int unsigned quiet_clocks;
  bit shadow_rst_seen;
  bit [7:0] edges_seen;
  bit [11:0] busy_clocks;  // clocks of the running self-test before this one
  bit started;
  bit history_valid;
  logic [GROUPS-1:0] real_mismatch;
  logic injecting;  // even clocks of a self-test inject, odd ones are clean
  logic st_miss;

  initial begin
    quiet_clocks    = 0;
    shadow_rst_seen = 1'b1;
    edges_seen      = '0;
    busy_clocks     = '0;
  end

  always @(posedge clk) begin
    quiet_clocks    <= (rst || master_rst) ? 0 : quiet_clocks + 1;
    shadow_rst_seen <= shadow_rst;
    if (edges_seen != 8'hFF) begin
      edges_seen <= edges_seen + 1'b1;
    end
    busy_clocks <= st_busy ? busy_clocks + 1'b1 : '0;
  end

  assign started       = edges_seen != 0;
  assign history_valid = edges_seen > 8'(MasterLag);
  assign real_mismatch = detected & ~expected;
  assign injecting     = st_busy && !busy_clocks[0];
  assign st_miss       = injecting && comparing && ((detected & expected) == '0);

  // In clock c the compare sees master_data of clock c - DELAY and shadow_data
  // of clock c, so a shadow difference in clock c raises lockstep_error from
  // c + 1 and a master difference from c + DELAY + 1 (with a_error_rises).
  a_master_operand :
  assert property (@(posedge clk) disable iff (!history_valid) master_q == $past(
      master_data, MasterLag
  ))
  else $error("lockstep_cmp: the master operand is not master_data of DELAY clocks before");

  a_shadow_operand :
  assert property (@(posedge clk) disable iff (!started) shadow_operand == shadow_data)
  else $error("lockstep_cmp: the shadow operand is not shadow_data of its own clock");

  a_enable_rule :
  assert property (@(posedge clk) disable iff (!history_valid)
    comparing == (!shadow_rst_seen && (quiet_clocks >= MasterLag)))
  else $error("lockstep_cmp: COMPARING does not follow the enable rule");

  // COMPARING and the latched status change only at clk edges, never when a
  // side's reset asserts between edges.
  edge_only_checker #(
      .WIDTH(5 + GROUPS),
      .NAME ("lockstep_cmp: COMPARING or the latched status")
  ) u_status_at_edges (
      .clk    (clk),
      .enable (started),
      .watched({comparing, error, syndrome, st_busy, st_abort, st_error})
  );

  a_no_mismatch_when_disabled :
  assert property (@(posedge clk) disable iff (!started) !comparing |-> detected == '0)
  else $error("lockstep_cmp: mismatch reported while not comparing");

  a_error_rises :
  assert property (@(posedge clk) disable iff (rst || !started)
    !error && (real_mismatch != '0) |=> error && (syndrome == $past(
      real_mismatch
  )))
  else $error("lockstep_cmp: a real mismatch did not latch ERROR with its syndrome");

  a_error_cause :
  assert property (@(posedge clk) disable iff (rst || !started)
    !error && (real_mismatch == '0) |=> !error)
  else $error("lockstep_cmp: ERROR without a real mismatch");

  a_error_held :
  assert property (@(posedge clk) disable iff (rst || !started) error |=> error && $stable(
      syndrome
  ))
  else $error("lockstep_cmp: ERROR or SYNDROME changed before reset");

  a_reset_clears :
  assert property (@(posedge clk) disable iff (!started)
    rst |=> !error && (syndrome == '0) && !st_busy && !st_error && (st_syndrome == '0))
  else $error("lockstep_cmp: reset did not clear the error and self-test state");

  a_no_injection :
  assert property (@(posedge clk) disable iff (rst || !started)
    !injecting |-> (mask == '0) && (expected == '0))
  else $error("lockstep_cmp: injection outside an injection clock of a self-test");

  a_one_injection :
  assert property (@(posedge clk) disable iff (rst || !started) injecting |-> $onehot(
      mask
  ) && $onehot(
      expected
  ))
  else $error("lockstep_cmp: an injection clock without exactly one injected bit");

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned Offset = group_offset(GROUP_WIDTHS, g);
    localparam int unsigned Width = int'(GROUP_WIDTHS[g]);
    a_injection_in_group :
    assert property (@(posedge clk) disable iff (rst || !started)
      injecting && expected[g] |-> (mask[Offset+:Width] != '0))
    else $error("lockstep_cmp: injected bit outside the expected group %0d", g);
  end

  a_start_accepted :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_start && comparing && !st_busy |=> st_busy && !st_done && !st_last_fail && !st_abort)
  else $error("lockstep_cmp: an acceptable self-test start was not taken");

  a_start_ignored :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_start && !comparing && !st_busy |=> !st_busy)
  else $error("lockstep_cmp: a self-test started while not comparing");

  a_self_test_runs :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_busy && comparing && (busy_clocks != 12'(2 * TOTAL_WIDTH - 1)) |=> st_busy)
  else $error("lockstep_cmp: self-test ended before the last bit");

  a_self_test_ends :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_busy && comparing && (busy_clocks == 12'(2 * TOTAL_WIDTH - 1)) |=> !st_busy && st_done)
  else $error("lockstep_cmp: self-test did not end after 2 x TOTAL_WIDTH clocks");

  a_self_test_abandoned :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_busy && !comparing |=> !st_busy && st_abort && !st_done)
  else $error("lockstep_cmp: self-test not abandoned when comparison stopped");

  a_miss_fails :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_miss |=> st_error && st_last_fail && ((st_syndrome & $past(
      expected
  )) != '0))
  else $error("lockstep_cmp: an undetected injection did not fail the self-test");

  a_fail_cause :
  assert property (@(posedge clk) disable iff (rst || !started) !st_error && !st_miss |=> !st_error)
  else $error("lockstep_cmp: self-test error without an undetected injection");

  a_fail_held :
  assert property (@(posedge clk) disable iff (rst || !started)
    st_error |=> st_error && ((st_syndrome & $past(
      st_syndrome
  )) == $past(
      st_syndrome
  )))
  else $error("lockstep_cmp: self-test error or its syndrome cleared before reset");

  c_comparing :
  cover property (@(posedge clk) disable iff (rst) $rose(comparing));
  c_error :
  cover property (@(posedge clk) disable iff (rst) $rose(error));
  c_error_in_self_test :
  cover property (@(posedge clk) disable iff (rst) st_busy && $rose(error));
  c_self_test_done :
  cover property (@(posedge clk) disable iff (rst) $rose(st_done));
  c_self_test_fail :
  cover property (@(posedge clk) disable iff (rst) $rose(st_error));
  c_self_test_abort :
  cover property (@(posedge clk) disable iff (rst) $rose(st_abort));

endmodule

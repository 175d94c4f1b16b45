// lockstep_cmp_formal: lockstep_cmp with a free master side and a shadow
// side that equals the master side of DELAY clocks earlier whenever the
// master was out of reset then and the shadow's flops cannot have taken a
// reset now (and is free otherwise); the shadow's reset is the master's,
// delayed, or a reset of the shadow alone. Register port and resets free after
// a first clock of reset. Neither error output may ever rise, and
// STATUS.COMPARING follows the specification's enable rule. With DIFFERENCES,
// the shadow side is free and no self-test starts: ERROR and SYNDROME follow
// the error latch of the specification clock for clock.
module lockstep_cmp_formal
  import reg_port_pkg::*;
  import lockstep_pkg::*;
#(
    parameter  int unsigned   GROUPS       = 3,
    parameter  group_widths_t GROUP_WIDTHS = {8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd4, 8'd1, 8'd3},
    parameter  int unsigned   DELAY        = 5,
    parameter  bit            DIFFERENCES  = 1'b0,
    localparam int unsigned   TOTAL_WIDTH  = total_width(GROUP_WIDTHS, GROUPS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [LockstepAddrWidth-1:0] reg_addr,
    input logic [     RegDataWidth-1:0] reg_wdata,
    input logic                         reg_write,
    input logic                         reg_read,
    input logic                         master_rst_n,
    input logic                         shadow_alone_rst_n,  // a reset of the shadow only
    input logic [      TOTAL_WIDTH-1:0] master_data,
    input logic [      TOTAL_WIDTH-1:0] shadow_data
);

  // Clocks from the start, up to 2: every reset is asserted in the first clock
  // and reaches the flops at the edge that ends the second (a plain reset_sync
  // is a flop of the clock), so the checks start in the third.
  logic [1:0] clocks_seen = '0;
  logic first_clock;
  logic checking;
  // Each reset's conditioning, written from the specification (Reset
  // conditioning in Companion blocks). A plain reset_sync's reset is 1 in a
  // clock when its pin was low in one of the two clocks before: a pin that
  // falls inside clock c gives it from clock c + 1, and the domain's flops take
  // it at the edge that ends c + 1. The copy of the shadow's reset, asserted
  // at once, is also 1 in the clock in which the pin is low. Both release in
  // the 2nd clock after the pin rises. Index 0: the comparator, 1: the master,
  // 2: the shadow.
  logic [2:0] reset_pins;
  logic [2:0] release_first;
  logic [2:0] release_second;
  logic [2:0] plain_reset;
  logic shadow_copy_reset;
  logic shadow_rst_n;
  // A pin is constant within a step, so a reset of a step is the conditioned
  // reset at the edge that ends that clock. Comparator or master in reset at
  // the edges ending each of the last DELAY clocks (index 0: the last clock),
  // and the copy of the shadow's at the edge ending the last clock.
  logic [DELAY-1:0] reset_seen;
  logic shadow_reset_seen;
  logic comparing_expected;
  logic [TOTAL_WIDTH-1:0] data_history[DELAY];
  logic valid_history[DELAY];
  logic rst_n_history[DELAY];
  logic [RegDataWidth-1:0] reg_rdata;
  logic lockstep_error;
  logic selftest_error;
  // The error latch written from the specification: in clock c the shadow word
  // against master_data of clock c - DELAY, group by group; the first compared
  // clock with a difference sets ERROR and SYNDROME at the edge that ends it,
  // the comparator's reset clears them.
  logic [GROUPS-1:0] group_differs;
  logic error_expected;
  logic [GROUPS-1:0] syndrome_expected;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned Offset = group_offset(GROUP_WIDTHS, g);
    localparam int unsigned Width = int'(GROUP_WIDTHS[g]);
    assign group_differs[g] = shadow_data[Offset+:Width] != data_history[DELAY-1][Offset+:Width];
  end

  always_ff @(posedge clk) begin
    if (plain_reset[0]) begin
      error_expected    <= 1'b0;
      syndrome_expected <= '0;
    end else if (!error_expected && comparing_expected && (group_differs != '0)) begin
      error_expected    <= 1'b1;
      syndrome_expected <= group_differs;
    end
  end

  assign first_clock = clocks_seen == 2'd0;
  assign checking = clocks_seen == 2'd2;
  assign shadow_rst_n = rst_n_history[DELAY-1] && shadow_alone_rst_n;
  assign reset_pins = {shadow_rst_n, master_rst_n, rst_n};
  assign plain_reset = ~release_second;
  assign shadow_copy_reset = !(shadow_rst_n && release_second[2]);
  // The enable rule: compared in clock c exactly when the comparator's and the
  // master's conditioned resets were 0 at the edges ending c - DELAY .. c - 1
  // and the copy of the shadow's at the edge ending c - 1; nothing of clock c
  // itself.
  assign comparing_expected = (reset_seen == '0) && !shadow_reset_seen;

  always_ff @(posedge clk) begin
    if (clocks_seen != 2'd2) begin
      clocks_seen <= clocks_seen + 1'b1;
    end
    release_first     <= reset_pins;
    release_second    <= reset_pins & release_first;
    reset_seen[0]     <= plain_reset[0] || plain_reset[1];
    shadow_reset_seen <= shadow_copy_reset;
    data_history[0]   <= master_data;
    valid_history[0]  <= !plain_reset[1];
    rst_n_history[0]  <= master_rst_n;
    for (int i = 1; i < DELAY; i++) begin
      data_history[i]  <= data_history[i-1];
      valid_history[i] <= valid_history[i-1];
      rst_n_history[i] <= rst_n_history[i-1];
      reset_seen[i]    <= reset_seen[i-1];
    end
  end

  // Every reset is asserted in the first clock, as at power-up in a pair. A
  // side's reset reaches its flops no earlier than a plain reset_sync of its
  // pin does (at the 2nd edge after the fall), so the master's words are its
  // running ones in every clock with its plain reset 0, and the shadow's are
  // free in every clock with a plain reset of its pin 1: from the clock after
  // the fall, one clock before its reset values can appear. A fall inside the
  // setup and hold window of an edge that the shadow's own reset_sync takes at
  // that edge and the comparator's copy at the next is the pin falling just
  // after that edge, with the shadow's reset values one clock after the clock
  // of that fall, and so within the same rule.
  always_comb begin
    if (first_clock) begin
      assume (!rst_n && !master_rst_n);
    end
    if (DIFFERENCES) begin
      assume (!(reg_write && (reg_addr == RegCtrl) && reg_wdata[CtrlStStartBit]));
    end else if (valid_history[DELAY-1] && !plain_reset[2]) begin
      assume (shadow_data == data_history[DELAY-1]);
    end
  end

  lockstep_cmp #(
      .GROUPS      (GROUPS),
      .GROUP_WIDTHS(GROUP_WIDTHS),
      .DELAY       (DELAY)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_write     (reg_write),
      .reg_read      (reg_read),
      .reg_rdata     (reg_rdata),
      .master_rst_n  (master_rst_n),
      .shadow_rst_n  (shadow_rst_n),
      .master_data   (master_data),
      .shadow_data   (shadow_data),
      .lockstep_error(lockstep_error),
      .selftest_error(selftest_error)
  );

  always_comb begin
    if (checking && DIFFERENCES) begin
      a_error_latch : assert (lockstep_error == error_expected);
      // The SYNDROME register itself, so that induction sees it between reads, and
      // no self-test running, as none is started.
      a_syndrome_register : assert (u_dut.u_compare.syndrome_q == syndrome_expected);
      a_no_self_test : assert (!u_dut.status_link.st_busy);
      if (reg_read && (reg_addr == RegSyndrome)) begin
        a_syndrome : assert (reg_rdata[GROUPS-1:0] == syndrome_expected);
      end
    end
    if (checking) begin
      if (!DIFFERENCES) begin
        a_no_lockstep_error : assert (!lockstep_error);
      end
      a_no_selftest_error : assert (!selftest_error);
      if (reg_read && (reg_addr == RegStatus)) begin
        a_comparing_rule : assert (reg_rdata[StatusComparingBit] == comparing_expected);
      end
    end
  end

endmodule

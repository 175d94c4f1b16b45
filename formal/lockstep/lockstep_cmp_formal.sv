// lockstep_cmp_formal: lockstep_cmp with a free master side and a shadow
// side that equals the master side of DELAY clocks earlier whenever the
// master was out of reset then and the shadow is out of reset now (and is
// free otherwise); the shadow's reset is the master's, delayed, or a reset of
// the shadow alone. Register port and resets free after a first clock of
// reset. Neither error output may ever rise, and STATUS.COMPARING follows
// the specification's enable rule.
module lockstep_cmp_formal
  import reg_port_pkg::*;
  import lockstep_pkg::*;
#(
    parameter  int unsigned   GROUPS       = 3,
    parameter  group_widths_t GROUP_WIDTHS = {8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd4, 8'd1, 8'd3},
    parameter  int unsigned   DELAY        = 5,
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

  logic first_clock = 1'b1;
  // Each reset's conditioning, written from the specification: asserted
  // while the pin is low, released at the 2nd edge after it rises. Index 0:
  // the comparator, 1: the master, 2: the shadow.
  logic [2:0] reset_pins;
  logic [2:0] release_first;
  logic [2:0] release_second;
  logic [2:0] in_reset;
  logic shadow_rst_n;
  logic master_out_of_reset;
  // A pin is constant within a step, so in_reset of a step is the conditioned
  // reset at the edge that ends that clock: a reset asserting inside a clock is
  // 1 at that edge. Comparator or master in reset at the edges ending each of
  // the last DELAY + 1 clocks (index 0: the last clock), and the shadow at the
  // edge ending the last clock.
  logic [DELAY:0] reset_seen;
  logic shadow_reset_seen;
  logic comparing_expected;
  logic [TOTAL_WIDTH-1:0] data_history[DELAY];
  logic valid_history[DELAY];
  logic rst_n_history[DELAY];
  logic [RegDataWidth-1:0] reg_rdata;
  logic lockstep_error;
  logic selftest_error;

  assign shadow_rst_n = rst_n_history[DELAY-1] && shadow_alone_rst_n;
  assign reset_pins = {shadow_rst_n, master_rst_n, rst_n};
  assign in_reset = ~(reset_pins & release_second);
  assign master_out_of_reset = !in_reset[1];
  // The enable rule: compared in clock c exactly when the comparator and the
  // master were out of reset at the edges ending c - DELAY - 1 .. c - 1 and
  // the shadow at the edge ending c - 1; nothing of clock c itself.
  assign comparing_expected = (reset_seen == '0) && !shadow_reset_seen;

  always_ff @(posedge clk) begin
    first_clock       <= 1'b0;
    release_first     <= reset_pins;
    release_second    <= reset_pins & release_first;
    reset_seen[0]     <= in_reset[0] || in_reset[1];
    shadow_reset_seen <= in_reset[2];
    data_history[0]   <= master_data;
    valid_history[0]  <= master_out_of_reset;
    rst_n_history[0]  <= master_rst_n;
    for (int i = 1; i < DELAY; i++) begin
      data_history[i]  <= data_history[i-1];
      valid_history[i] <= valid_history[i-1];
      rst_n_history[i] <= rst_n_history[i-1];
    end
    for (int i = 1; i <= DELAY; i++) begin
      reset_seen[i] <= reset_seen[i-1];
    end
  end

  // Every reset is asserted in the first clock, as at power-up in a pair. The
  // shadow's outputs are free in every clock in which its conditioned reset is
  // 1: its own reset_sync may take a fall one edge before the comparator's
  // copy, so its reset values may already be on shadow_data in the clock in
  // which the comparator's shadow_rst_n falls.
  always_comb begin
    if (first_clock) begin
      assume (!rst_n && !master_rst_n);
    end
    if (valid_history[DELAY-1] && !in_reset[2]) begin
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
    if (!first_clock) begin
      a_no_lockstep_error : assert (!lockstep_error);
      a_no_selftest_error : assert (!selftest_error);
      if (reg_read && (reg_addr == RegStatus)) begin
        a_comparing_rule : assert (reg_rdata[StatusComparingBit] == comparing_expected);
      end
    end
  end

endmodule

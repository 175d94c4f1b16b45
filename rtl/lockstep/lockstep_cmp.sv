// lockstep_cmp: compares a master's outputs, delayed DELAY clocks more than a
// shadow's, with them in groups; latches the first mismatch with a syndrome per
// group, and tests its own compare network on command. Flat pins.
module lockstep_cmp
  import reg_port_pkg::*;
  import lockstep_pkg::*;
#(
    parameter  int unsigned   GROUPS       = 4,
    parameter  group_widths_t GROUP_WIDTHS = DefaultGroupWidths,
    parameter  int unsigned   DELAY        = 2,
    localparam int unsigned   TOTAL_WIDTH  = total_width(GROUP_WIDTHS, GROUPS)
) (
    input  logic                         clk,
    input  logic                         rst_n,           // comparator, asynchronous, active low
    input  logic [LockstepAddrWidth-1:0] reg_addr,
    input  logic [     RegDataWidth-1:0] reg_wdata,
    input  logic                         reg_write,
    input  logic                         reg_read,
    output logic [     RegDataWidth-1:0] reg_rdata,
    input  logic                         master_rst_n,    // master side's reset, asynchronous
    input  logic                         shadow_rst_n,    // shadow side's reset, asynchronous
    input  logic [      TOTAL_WIDTH-1:0] master_data,
    input  logic [      TOTAL_WIDTH-1:0] shadow_data,
    output logic                         lockstep_error,  // latched until rst_n
    output logic                         selftest_error   // latched until rst_n
);

  if (GROUPS < 1 || GROUPS > GroupsMax) begin : g_bad_groups
    $error("GROUPS must be 1..%0d", GroupsMax);
  end
  if (!widths_legal(GROUP_WIDTHS, GROUPS)) begin : g_bad_widths
    $error("GROUP_WIDTHS: groups below GROUPS must be 1..255 bits, the others 0");
  end
  if (TOTAL_WIDTH > TotalWidthMax) begin : g_bad_total
    $error("the compared word must be at most %0d bits", TotalWidthMax);
  end
  if (DELAY < 1 || DELAY > DelayMax) begin : g_bad_delay
    $error("DELAY must be 1..%0d", DelayMax);
  end

  // Each side's reset through the same wrapper as the side's own, so that the
  // comparator sees each side leave reset in the same clock as the side does.
  logic                   rst;
  logic                   master_rst;
  logic                   shadow_rst;
  logic [TOTAL_WIDTH-1:0] master_q;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  reset_sync u_master_rst_sync (
      .clk        (clk),
      .rst_n_async(master_rst_n),
      .rst        (master_rst)
  );

  // Asserted at once: never later than the shadow's own reset_sync, which
  // asserts at an edge, so the enable falls before a shadow output in reset
  // reaches the compare.
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_shadow_rst_sync (
      .clk        (clk),
      .rst_n_async(shadow_rst_n),
      .rst        (shadow_rst)
  );

  reg_port_if #(.ADDR_WIDTH(LockstepAddrWidth)) port ();
  lockstep_inject_if #(
      .GROUPS     (GROUPS),
      .TOTAL_WIDTH(TOTAL_WIDTH)
  ) inject_link ();
  lockstep_status_if #(.GROUPS(GROUPS)) status_link ();

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  // The master is delayed by the shadow's lag; the shadow is compared in its
  // own clock, so a difference on either side is latched at the next edge.
  lockstep_delay #(
      .WIDTH(TOTAL_WIDTH),
      .DELAY(DELAY)
  ) u_master_delay (
      .clk     (clk),
      .data_in (master_data),
      .data_out(master_q)
  );

  lockstep_compare #(
      .GROUPS      (GROUPS),
      .GROUP_WIDTHS(GROUP_WIDTHS),
      .DELAY       (DELAY),
      .TOTAL_WIDTH (TOTAL_WIDTH)
  ) u_compare (
      .clk        (clk),
      .rst        (rst),
      .master_rst (master_rst),
      .shadow_rst (shadow_rst),
      .master_q   (master_q),
      .shadow_data(shadow_data),
      .inject     (inject_link),
      .status     (status_link)
  );

  lockstep_selftest #(
      .GROUPS      (GROUPS),
      .GROUP_WIDTHS(GROUP_WIDTHS)
  ) u_selftest (
      .clk   (clk),
      .rst   (rst),
      .inject(inject_link),
      .status(status_link)
  );

  lockstep_regs #(
      .GROUPS(GROUPS),
      .DELAY (DELAY)
  ) u_regs (
      .port  (port),
      .status(status_link)
  );

  assign lockstep_error = status_link.error;
  assign selftest_error = status_link.st_error;

endmodule

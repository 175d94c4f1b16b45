// overseer_wdt: windowed watchdog. Register port and clock monitor on clk;
// counter and window logic on wdt_clk, asynchronous to it. Flat pins; every
// crossing is an rtl/lib wrapper, and a reset of either domain also resets
// the handshakes and the bad-key flag.
module overseer_wdt
  import reg_port_pkg::*;
  import wdt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,          // register domain, asynchronous, active low
    input  logic [WdtAddrWidth-1:0] reg_addr,
    input  logic [RegDataWidth-1:0] reg_wdata,
    input  logic                    reg_write,
    input  logic                    reg_read,
    output logic [RegDataWidth-1:0] reg_rdata,
    output logic                    trip,           // clk copy, latched until rst_n
    input  logic                    wdt_clk,
    input  logic                    wdt_rst_n,      // watchdog domain, asynchronous, active low
    input  logic                    enable_strap,   // asynchronous, 1 enables
    input  logic                    core_halted,    // asynchronous, from the sequencer
    output logic                    wdt_trip,       // latched until wdt_rst_n
    output logic                    wdt_reset_req,  // ResetPulseCycles wdt_clk clocks
    output logic                    wdt_warn
);

  // ---------------------------------------------------------------------------
  // Resets: one per domain, and one for the crossings asserted by either pin
  // ---------------------------------------------------------------------------
  logic rst;
  logic wdt_rst;
  logic cross_rst_n;
  logic wdt_rst_clk;
  logic cross_rst;
  logic cdc_rst;
  logic bad_key_to_wdt;
  logic wdt_cross_rst;
  logic snapshot_busy;

  assign cross_rst_n = rst_n && wdt_rst_n;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  reset_sync u_wdt_rst_sync (
      .clk        (wdt_clk),
      .rst_n_async(wdt_rst_n),
      .rst        (wdt_rst)
  );

  // The held snapshot takes the crossings' reset as the OR of the plain clk
  // copies of the two pins: on an rst_n fall it is reset at the same edge as
  // the clk copies of TRIPPED and CAUSE, so a register is never read half
  // reset.
  reset_sync u_wdt_rst_clk_sync (
      .clk        (clk),
      .rst_n_async(wdt_rst_n),
      .rst        (wdt_rst_clk)
  );

  assign cross_rst = rst || wdt_rst_clk;

  // The handshakes and the bad-key synchronizer take the crossings' reset at
  // once in both domains: their input gates mask a side from the moment its
  // pin term falls, so no request from before a reset is taken after it.
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_cdc_rst_sync (
      .clk        (clk),
      .rst_n_async(cross_rst_n),
      .rst        (cdc_rst)
  );

  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_wdt_cross_rst_sync (
      .clk        (wdt_clk),
      .rst_n_async(cross_rst_n),
      .rst        (wdt_cross_rst)
  );

  // ---------------------------------------------------------------------------
  // Register domain
  // ---------------------------------------------------------------------------
  reg_port_if #(.ADDR_WIDTH(WdtAddrWidth)) port ();
  wdt_regs_if regs_link ();
  wdt_core_if core_link ();
  wdt_mon_if mon_link ();
  logic toggle_sync;

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  wdt_regs u_regs (
      .clk      (clk),
      .rst      (rst),
      .cross_rst(cross_rst),
      .port     (port),
      .link     (regs_link),
      .mon      (mon_link)
  );

  wdt_clock_mon u_clock_mon (
      .clk        (clk),
      .rst        (rst),
      .toggle_sync(toggle_sync),
      .link       (mon_link)
  );

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  cdc_handshake #(
      .WIDTH($bits(wdt_event_t))
  ) u_event_cdc (
      .src_clk  (clk),
      .src_rst  (cdc_rst),
      .src_valid(regs_link.event_valid),
      .src_data (regs_link.event_word),
      .src_busy (regs_link.event_busy),
      .dst_clk  (wdt_clk),
      .dst_rst  (wdt_cross_rst),
      .dst_valid(core_link.event_valid),
      .dst_data (core_link.event_word)
  );

  // Masked from the moment the crossings' pin term falls, as a handshake's
  // request is: the flag clears only at the clk domain's reset edge, and a
  // watchdog domain that leaves a short reset first must not take it.
  assign bad_key_to_wdt = regs_link.bad_key && !cdc_rst;

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_bad_key_sync (
      .clk     (wdt_clk),
      .rst     (wdt_cross_rst),
      .async_in(bad_key_to_wdt),
      .sync_out(core_link.bad_key)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_strap_sync (
      .clk     (wdt_clk),
      .rst     (wdt_rst),
      .async_in(enable_strap),
      .sync_out(core_link.strap)
  );

  // The strap also switches the clock monitor on, in clk: a stopped wdt_clk
  // must not keep it off.
  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_strap_clk_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(enable_strap),
      .sync_out(regs_link.strap)
  );

  // The watchdog domain's toggle, one change per wdt_clk edge, for the
  // clock monitor; free running, so no handshake.
  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(core_link.clock_toggle),
      .sync_out(toggle_sync)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_halted_sync (
      .clk     (wdt_clk),
      .rst     (wdt_rst),
      .async_in(core_halted),
      .sync_out(core_link.halted)
  );

  // Free running: a new snapshot is loaded as soon as the last one is through.
  cdc_handshake #(
      .WIDTH($bits(wdt_snapshot_t))
  ) u_snapshot_cdc (
      .src_clk  (wdt_clk),
      .src_rst  (wdt_cross_rst),
      .src_valid(!snapshot_busy),
      .src_data (core_link.snapshot),
      .src_busy (snapshot_busy),
      .dst_clk  (clk),
      .dst_rst  (cdc_rst),
      .dst_valid(regs_link.snapshot_valid),
      .dst_data (regs_link.snapshot)
  );

  // ---------------------------------------------------------------------------
  // Watchdog domain
  // ---------------------------------------------------------------------------
  wdt_core u_core (
      .clk (wdt_clk),
      .rst (wdt_rst),
      .link(core_link)
  );

  assign trip          = regs_link.trip;
  assign wdt_trip      = core_link.trip;
  assign wdt_reset_req = core_link.reset_req;
  assign wdt_warn      = core_link.warn;

endmodule

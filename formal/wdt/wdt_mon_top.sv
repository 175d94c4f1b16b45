// wdt_mon_top: the register domain of overseer_wdt, wdt_regs with
// wdt_clock_mon, with the register port, the crossings' clk side, the
// synchronized strap and the synchronized wdt_clk toggle as free inputs, so
// that the toggle may behave as any wdt_clk would. A snapshot shows a trip
// exactly with a cause, as the proof on wdt_core shows for its source.
module wdt_mon_top
  import reg_port_pkg::*;
  import wdt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             cross_rst,
    input  logic          [WdtAddrWidth-1:0] addr,
    input  logic          [RegDataWidth-1:0] wdata,
    input  logic                             write,
    input  logic                             read,
    output logic          [RegDataWidth-1:0] rdata,
    input  logic                             event_busy,
    input  logic                             snapshot_valid,
    input  wdt_snapshot_t                    snapshot,
    input  logic                             strap,
    input  logic                             toggle_sync,
    output logic                             event_valid,
    output wdt_event_t                       event_word,
    output logic                             bad_key,
    output logic                             trip
);

  reg_port_if #(.ADDR_WIDTH(WdtAddrWidth)) port ();
  wdt_regs_if regs_link ();
  wdt_mon_if mon_link ();

  assign port.addr                = addr;
  assign port.wdata               = wdata;
  assign port.write               = write;
  assign port.read                = read;
  assign rdata                    = port.rdata;
  assign regs_link.event_busy     = event_busy;
  assign regs_link.snapshot_valid = snapshot_valid;
  assign regs_link.snapshot       = snapshot;
  assign regs_link.strap          = strap;
  assign event_valid              = regs_link.event_valid;
  assign event_word               = regs_link.event_word;
  assign bad_key                  = regs_link.bad_key;
  assign trip                     = regs_link.trip;

  always_comb begin
    assume (snapshot.tripped == (snapshot.cause != '0));
    // The crossings' reset is asserted whenever the register domain's is.
    assume (!rst || cross_rst);
  end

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

endmodule

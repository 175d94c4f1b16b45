// icap_core_top: overseer_icap without its synchronizers, so that every
// synchronized input, register-port signal and the reset is a free input.
module icap_core_top
  import reg_port_pkg::*;
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic [IcapAddrWidth-1:0] reg_addr,
    input  logic [ RegDataWidth-1:0] reg_wdata,
    input  logic                     reg_write,
    input  logic                     reg_read,
    output logic [ RegDataWidth-1:0] reg_rdata,
    input  logic [     CHANNELS-1:0] cap_sync,
    output logic [     CHANNELS-1:0] irq
);

  reg_port_if #(.ADDR_WIDTH(IcapAddrWidth)) port ();
  icap_timebase_if timebase_link ();
  icap_chan_if #(.CHANNELS(CHANNELS)) chan_link ();

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  icap_timebase u_timebase (
      .clk (clk),
      .rst (rst),
      .link(timebase_link)
  );

  icap_debounce #(
      .CHANNELS(CHANNELS)
  ) u_debounce (
      .clk     (clk),
      .rst     (rst),
      .sync_in (cap_sync),
      .timebase(timebase_link),
      .link    (chan_link)
  );

  icap_regs #(
      .CHANNELS(CHANNELS)
  ) u_regs (
      .clk     (clk),
      .rst     (rst),
      .port    (port),
      .timebase(timebase_link),
      .chan    (chan_link),
      .irq     (irq)
  );

endmodule

// overseer_icap: debounced input capture with timestamps. Each input passes a
// two-flop synchronizer and a debouncer on the shared prescaled tick; an
// accepted edge captures the timestamp, raises the channel's irq and enters
// the sequence-of-events FIFO, whose not-empty state drives event_irq.
module overseer_icap
  import reg_port_pkg::*;
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS    = 4,
    parameter int unsigned EVENT_DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,      // asynchronous, active low
    input  logic [IcapAddrWidth-1:0] reg_addr,
    input  logic [ RegDataWidth-1:0] reg_wdata,
    input  logic                     reg_write,
    input  logic                     reg_read,
    output logic [ RegDataWidth-1:0] reg_rdata,
    input  logic [     CHANNELS-1:0] cap_in,     // asynchronous
    output logic [     CHANNELS-1:0] irq,
    output logic                     event_irq
);

  if (CHANNELS < 1 || CHANNELS > ChannelsMax) begin : g_bad_channels
    $error("overseer_icap: CHANNELS must be 1..%0d", ChannelsMax);
  end
  if (EVENT_DEPTH < 2 || EVENT_DEPTH > EventDepthMax || (EVENT_DEPTH & (EVENT_DEPTH - 1)) != 0)
  begin : g_bad_event_depth
    $error("overseer_icap: EVENT_DEPTH must be a power of two, 2..%0d", EventDepthMax);
  end

  logic                rst;
  logic [CHANNELS-1:0] cap_sync;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  sync_2ff #(
      .WIDTH      (CHANNELS),
      .RESET_VALUE('0)
  ) u_cap_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(cap_in),
      .sync_out(cap_sync)
  );

  reg_port_if #(.ADDR_WIDTH(IcapAddrWidth)) port ();
  icap_timebase_if timebase_link ();
  icap_chan_if #(.CHANNELS(CHANNELS)) chan_link ();
  icap_fifo_if fifo_link ();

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

  icap_fifo #(
      .CHANNELS   (CHANNELS),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_fifo (
      .clk     (clk),
      .rst     (rst),
      .timebase(timebase_link),
      .chan    (chan_link),
      .link    (fifo_link)
  );

  icap_regs #(
      .CHANNELS   (CHANNELS),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_regs (
      .clk      (clk),
      .rst      (rst),
      .port     (port),
      .timebase (timebase_link),
      .chan     (chan_link),
      .fifo     (fifo_link),
      .irq      (irq),
      .event_irq(event_irq)
  );

endmodule

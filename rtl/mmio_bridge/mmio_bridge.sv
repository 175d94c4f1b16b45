// mmio_bridge: lets a sequencer program reach the register ports of up to
// four companion blocks through four of its MMIO registers (ADDR, WDATA,
// CMD, RDATA). Read data and status return through the field write port.
module mmio_bridge
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned ADDR_INDEX  = 6,  // register 28
    parameter int unsigned WDATA_INDEX = 7,  // register 29
    parameter int unsigned CMD_INDEX   = 8,  // register 30, also the status
    parameter int unsigned RDATA_INDEX = 9,  // register 31
    parameter int unsigned TARGETS     = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,             // asynchronous, active low
    // The sequencer's MMIO pins; the bridge reads ADDR, WDATA and CMD only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    MmioCount*8-1:0] mmio_value,
    input  logic [      MmioCount-1:0] mmio_write_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [                4:0] field_wr_addr,
    output logic [                7:0] field_wr_data,
    output logic                       field_wr_strobe,
    input  logic                       field_wr_lost,
    // Target register ports
    output logic [TargetAddrWidth-1:0] tgt_addr,
    output logic [                7:0] tgt_wdata,
    output logic [        TARGETS-1:0] tgt_write,
    output logic [        TARGETS-1:0] tgt_read,
    input  logic [      8*TARGETS-1:0] tgt_rdata,
    // Status
    output logic                       bridge_busy,
    output logic                       status_lost
);

  if (ADDR_INDEX >= MmioCount || WDATA_INDEX >= MmioCount || CMD_INDEX >= MmioCount
      || RDATA_INDEX >= MmioCount) begin : g_bad_index
    $error("mmio_bridge: MMIO indices must be 0..%0d", MmioCount - 1);
  end
  if (ADDR_INDEX == WDATA_INDEX || ADDR_INDEX == CMD_INDEX || ADDR_INDEX == RDATA_INDEX
      || WDATA_INDEX == CMD_INDEX || WDATA_INDEX == RDATA_INDEX || CMD_INDEX == RDATA_INDEX)
  begin : g_same_index
    $error("mmio_bridge: MMIO indices must be distinct");
  end
  if (TARGETS < 1 || TARGETS > TargetsMax) begin : g_bad_targets
    $error("mmio_bridge: TARGETS must be 1..%0d", TargetsMax);
  end
  if (RETRY_LIMIT > RetryLimitMax) begin : g_bad_retry_limit
    $error("mmio_bridge: RETRY_LIMIT must be 0..%0d", RetryLimitMax);
  end

  logic rst;

  reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  bridge_mmio_if mmio ();
  bridge_bus_if bus ();

  assign mmio.cmd_event   = mmio_write_event[CMD_INDEX];
  assign mmio.cmd_value   = mmio_value[8*CMD_INDEX+:8];
  assign mmio.addr_value  = mmio_value[8*ADDR_INDEX+:8];
  assign mmio.wdata_value = mmio_value[8*WDATA_INDEX+:8];
  assign mmio.field_lost  = field_wr_lost;
  assign field_wr_addr    = mmio.field_addr;
  assign field_wr_data    = mmio.field_data;
  assign field_wr_strobe  = mmio.field_strobe;

  bridge_seq #(
      .CMD_INDEX  (CMD_INDEX),
      .RDATA_INDEX(RDATA_INDEX),
      .TARGETS    (TARGETS),
      .RETRY_LIMIT(RETRY_LIMIT)
  ) u_seq (
      .clk        (clk),
      .rst        (rst),
      .mmio       (mmio),
      .bus        (bus),
      .busy       (bridge_busy),
      .status_lost(status_lost)
  );

  bridge_fanout #(
      .TARGETS(TARGETS)
  ) u_fanout (
      .bus      (bus),
      .tgt_addr (tgt_addr),
      .tgt_wdata(tgt_wdata),
      .tgt_write(tgt_write),
      .tgt_read (tgt_read),
      .tgt_rdata(tgt_rdata)
  );

endmodule

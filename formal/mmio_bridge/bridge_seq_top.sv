// bridge_seq_top: bridge_seq with every input of its interfaces a free input
// (parameters default to the block's, so bridge_seq.sby proves the default set).
module bridge_seq_top
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned TARGETS = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         cmd_event,
    input  logic [                  7:0] cmd_value,
    input  logic [                  7:0] addr_value,
    input  logic [                  7:0] wdata_value,
    input  logic                         field_lost,
    input  logic [                  7:0] bus_rdata,
    output logic [                  4:0] field_addr,
    output logic [                  7:0] field_data,
    output logic                         field_strobe,
    output logic [TargetSelectWidth-1:0] bus_target,
    output logic [  TargetAddrWidth-1:0] bus_addr,
    output logic [                  7:0] bus_wdata,
    output logic                         bus_write,
    output logic                         bus_read,
    output logic                         busy,
    output logic                         status_lost
);

  bridge_mmio_if mmio ();
  bridge_bus_if bus ();

  assign mmio.cmd_event   = cmd_event;
  assign mmio.cmd_value   = cmd_value;
  assign mmio.addr_value  = addr_value;
  assign mmio.wdata_value = wdata_value;
  assign mmio.field_lost  = field_lost;
  assign bus.rdata        = bus_rdata;
  assign field_addr       = mmio.field_addr;
  assign field_data       = mmio.field_data;
  assign field_strobe     = mmio.field_strobe;
  assign bus_target       = bus.target;
  assign bus_addr         = bus.addr;
  assign bus_wdata        = bus.wdata;
  assign bus_write        = bus.write;
  assign bus_read         = bus.read;

  bridge_seq #(
      .TARGETS    (TARGETS),
      .RETRY_LIMIT(RETRY_LIMIT)
  ) u_seq (
      .clk        (clk),
      .rst        (rst),
      .mmio       (mmio),
      .bus        (bus),
      .busy       (busy),
      .status_lost(status_lost)
  );

endmodule

// bridge_bus_if: one register-port access with its target select, from the
// bridge's sequencer to the fan-out onto the target ports.
interface bridge_bus_if;
  import mmio_bridge_pkg::*;

  logic [TargetSelectWidth-1:0] target;
  logic [  TargetAddrWidth-1:0] addr;
  logic [                  7:0] wdata;
  logic                         write;
  logic                         read;
  logic [                  7:0] rdata;  // read data of the selected target

  modport seq(output target, output addr, output wdata, output write, output read, input rdata);
  modport fanout(input target, input addr, input wdata, input write, input read, output rdata);
endinterface

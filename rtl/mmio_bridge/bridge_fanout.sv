// bridge_fanout: puts the bridge's one access on the flat target ports: the
// shared address and write data, a strobe for the selected target only, and
// that target's read data back.
module bridge_fanout
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned TARGETS = 4
) (
           bridge_bus_if.fanout                       bus,
    output logic                [TargetAddrWidth-1:0] tgt_addr,
    output logic                [                7:0] tgt_wdata,
    output logic                [        TARGETS-1:0] tgt_write,
    output logic                [        TARGETS-1:0] tgt_read,
    input  logic                [      8*TARGETS-1:0] tgt_rdata
);

  always_comb begin
    tgt_write = '0;
    tgt_read  = '0;
    bus.rdata = '0;
    for (int target_index = 0; target_index < TARGETS; target_index++) begin
      if (32'(bus.target) == target_index) begin
        tgt_write[target_index] = bus.write;
        tgt_read[target_index]  = bus.read;
        bus.rdata               = tgt_rdata[8*target_index+:8];
      end
    end
  end

  assign tgt_addr  = bus.addr;
  assign tgt_wdata = bus.wdata;

endmodule

// prog_mem_port: program-memory pin multiplexer. The host (cmd_exec) drives
// the pins while it owns the bus (core halted), the core's fetch otherwise.
// Both masters drive from their own registers; this unit adds no state.
module prog_mem_port
  import overseer_pkg::*;
(
    input  logic                            host_owns,
           prog_mem_if.port                 core_bus,
           prog_mem_if.port                 host_bus,
    output logic            [  PcWidth-1:0] rom_addr,
    input  logic            [InsnWidth-1:0] rom_data,
    output logic                            rom_re,
    output logic                            rom_we,
    output logic            [InsnWidth-1:0] rom_wdata
);

  // The core never writes program memory, so its write side is not wired.
  logic unused_core_write;

  assign unused_core_write  = ^{core_bus.write_strobe, core_bus.write_data};

  assign rom_addr           = host_owns ? host_bus.addr : core_bus.addr;
  assign rom_re             = host_owns ? host_bus.read_enable : core_bus.read_enable;
  // Gated by ownership so that no host strobe can reach the pin while the
  // core runs from the same memory.
  assign rom_we             = host_owns && host_bus.write_strobe;
  assign rom_wdata          = host_bus.write_data;

  assign core_bus.read_data = rom_data;
  assign host_bus.read_data = rom_data;

endmodule

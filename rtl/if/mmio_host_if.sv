// mmio_host_if: cmd_exec's port into mmio_regs. write_lost is high in the
// clock of write_strobe when a CPU write to the same register wins.
interface mmio_host_if;
  import overseer_pkg::*;

  logic [MmioIndexWidth-1:0] index;  // 0..9 = register 22..31
  logic                      read_strobe;
  logic                      write_strobe;
  logic [     DataWidth-1:0] write_data;
  logic [     DataWidth-1:0] read_data;
  logic                      write_lost;

  modport host(
      output index,
      output read_strobe,
      output write_strobe,
      output write_data,
      input read_data,
      input write_lost
  );
  modport regs(
      input index,
      input read_strobe,
      input write_strobe,
      input write_data,
      output read_data,
      output write_lost
  );
endinterface

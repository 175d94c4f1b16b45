// mmio_cpu_if: the core's port into mmio_regs. read_strobe in Q3 of an
// instruction that reads the register, write_strobe in Q4 of one that writes it.
interface mmio_cpu_if;
  import overseer_pkg::*;

  logic [MmioIndexWidth-1:0] index;  // 0..9 = register 22..31
  logic                      read_strobe;
  logic                      write_strobe;
  logic [     DataWidth-1:0] write_data;
  logic [     DataWidth-1:0] read_data;  // value of the indexed register, combinational

  modport cpu(
      output index,
      output read_strobe,
      output write_strobe,
      output write_data,
      input read_data
  );
  modport regs(
      input index,
      input read_strobe,
      input write_strobe,
      input write_data,
      output read_data
  );
endinterface

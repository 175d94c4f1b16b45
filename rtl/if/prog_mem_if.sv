// prog_mem_if: one master's view of the program-memory bus. The core and
// cmd_exec each drive one instance from their own registers; prog_mem_port
// selects between them. read_data is ROM_DATA as it arrives at the pins.
interface prog_mem_if;
  import overseer_pkg::*;

  logic [  PcWidth-1:0] addr;
  logic                 read_enable;
  logic                 write_strobe;
  logic [InsnWidth-1:0] write_data;
  logic [InsnWidth-1:0] read_data;

  modport master(
      output addr,
      output read_enable,
      output write_strobe,
      output write_data,
      input read_data
  );
  modport port(
      input addr,
      input read_enable,
      input write_strobe,
      input write_data,
      output read_data
  );
endinterface

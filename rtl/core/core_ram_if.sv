// core_ram_if: the register file's access to the data RAM instance in the
// core top, and the host's RAM requests from the debug port. RAM words are
// {parity, byte}. The RAM wrapper has flat ports: seq_core, which holds it,
// connects the array members itself.
interface core_ram_if;
  import overseer_pkg::*;

  logic [RamAddrWidth-1:0] read_addr;
  logic [RamWordWidth-1:0] read_data;  // {parity, byte}
  logic                    write_enable;
  logic [RamAddrWidth-1:0] write_addr;
  logic [RamWordWidth-1:0] write_data;  // {parity, byte}
  logic                    host_read;
  logic                    host_write;
  logic [RamAddrWidth-1:0] host_addr;
  logic [   DataWidth-1:0] host_wdata;
  logic [   DataWidth-1:0] host_rdata;
  logic                    host_grant;
  logic                    host_parity_error;  // with a read grant: the word has bad parity
  logic                    parity_inject;  // the next RAM write stores inverted parity

  modport access (  // regfile
      output read_addr,
      input read_data,
      output write_enable,
      output write_addr,
      output write_data,
      input host_read,
      input host_write,
      input host_addr,
      input host_wdata,
      output host_rdata,
      output host_grant,
      output host_parity_error,
      output parity_inject
  );
  modport host(  // core_ports
      output host_read,
      output host_write,
      output host_addr,
      output host_wdata,
      input host_rdata,
      input host_grant,
      input host_parity_error,
      input parity_inject
  );
endinterface

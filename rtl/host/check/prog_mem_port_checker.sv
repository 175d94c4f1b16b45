// prog_mem_port_checker: the pins follow the owner, the write strobe reaches
// the memory only from the host while it owns the bus, and the core never
// writes. The unit has no clock, so these are deferred immediate assertions.
module prog_mem_port_checker
  import overseer_pkg::*;
(
    input logic                 host_owns,
    input logic [  PcWidth-1:0] core_addr,
    input logic                 core_read_enable,
    input logic                 core_write_strobe,
    input logic [InsnWidth-1:0] core_read_data,
    input logic [  PcWidth-1:0] host_addr,
    input logic                 host_read_enable,
    input logic                 host_write_strobe,
    input logic [InsnWidth-1:0] host_write_data,
    input logic [InsnWidth-1:0] host_read_data,
    input logic [  PcWidth-1:0] rom_addr,
    input logic [InsnWidth-1:0] rom_data,
    input logic                 rom_re,
    input logic                 rom_we,
    input logic [InsnWidth-1:0] rom_wdata
);

  always_comb begin
    a_no_write_while_core_owns :
    assert final (host_owns || !rom_we)
    else $error("prog_mem_port: rom_we while the core owns the bus");

    a_core_never_writes :
    assert final (!core_write_strobe)
    else $error("prog_mem_port: write strobe from the core");

    a_write_from_host :
    assert final (rom_we == (host_owns && host_write_strobe))
    else $error("prog_mem_port: rom_we does not follow the host strobe");

    a_write_data_from_host :
    assert final (rom_wdata == host_write_data)
    else $error("prog_mem_port: rom_wdata not the host's write data");

    a_addr_follows_owner :
    assert final (rom_addr == (host_owns ? host_addr : core_addr))
    else $error("prog_mem_port: rom_addr not the owner's address");

    a_read_enable_follows_owner :
    assert final (rom_re == (host_owns ? host_read_enable : core_read_enable))
    else $error("prog_mem_port: rom_re not the owner's read enable");

    a_read_data_to_both :
    assert final ((core_read_data == rom_data) && (host_read_data == rom_data))
    else $error("prog_mem_port: read data not ROM_DATA");
  end

endmodule

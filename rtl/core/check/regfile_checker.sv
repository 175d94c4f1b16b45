// regfile_checker: RAM and MMIO strobes only in their phases, the read port
// with the core in Q3, host writes only while halted, STATUS bit 6 zero, and
// W/STATUS/BANK/FSR changing only at a commit, a debug write or a reset.
module regfile_checker
  import overseer_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    halted,
    input logic                    exec_capture,
    input logic                    ram_read_phase,
    input logic                    commit,
    input logic                    core_reset,
    input logic                    reg_write_en,
    input logic [RamAddrWidth-1:0] core_ram_addr,
    input logic [RamAddrWidth-1:0] read_addr,
    input logic                    write_enable,
    input logic                    host_read,
    input logic                    host_write,
    input logic                    host_grant,
    input logic                    mmio_read_strobe,
    input logic                    mmio_write_strobe,
    input logic [   DataWidth-1:0] w,
    input logic [   DataWidth-1:0] status,
    input logic [   BankWidth-1:0] bank,
    input logic [   DataWidth-1:0] fsr,
    input logic                    core_ram_write
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts once the reset has been seen at a clock edge.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
  end
  assign checks_off = rst || !armed;

  a_ram_write_phase :
  assert property (@(posedge clk) disable iff (checks_off) write_enable |-> commit || halted)
  else $error("regfile: RAM write outside Q4 while running");

  a_core_owns_read_port :
  assert property (@(posedge clk) disable iff (checks_off) ram_read_phase |-> (read_addr == core_ram_addr))
  else $error("regfile: RAM read port not with the core in Q3");

  a_halted_no_core_ram_write :
  assert property (@(posedge clk) disable iff (checks_off) halted |-> !core_ram_write)
  else $error("regfile: RAM write by a halted core");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (checks_off) host_grant |-> host_read || host_write)
  else $error("regfile: RAM grant without a request");

  a_no_read_grant_in_q3 :
  assert property (@(posedge clk) disable iff (checks_off)
      host_grant && host_read && !host_write |-> !ram_read_phase)
  else $error("regfile: host read granted in Q3");

  a_host_write_halted :
  assert property (@(posedge clk) disable iff (checks_off) host_grant && host_write |-> halted)
  else $error("regfile: host RAM write granted while running");

  a_read_waits_one_clock :
  assert property (@(posedge clk) disable iff (checks_off) host_read && !host_grant |-> ram_read_phase)
  else $error("regfile: host read refused outside Q3");

  a_mmio_read_q3 :
  assert property (@(posedge clk) disable iff (checks_off) mmio_read_strobe |-> exec_capture)
  else $error("regfile: MMIO read strobe outside Q3");

  a_mmio_write_q4 :
  assert property (@(posedge clk) disable iff (checks_off) mmio_write_strobe |-> commit)
  else $error("regfile: MMIO write strobe outside a Q4 commit");

  a_status_bit6_zero :
  assert property (@(posedge clk) disable iff (checks_off) !status[StatusZero])
  else $error("regfile: STATUS bit 6 set");

  a_registers_change_at_commit :
  assert property (@(posedge clk) disable iff (checks_off)
      !commit && !reg_write_en && !core_reset |=> $stable(
      {w, status, bank, fsr}
  ))
  else $error("regfile: W, STATUS, BANK or FSR changed outside a commit");

endmodule

// mmio_regs_checker: write priority CPU > host > field per register, the
// lost indications, events one clock after each CPU or host strobe, ignored
// field addresses outside 22..31, reset to zero and combinational reads.
// A clock edge at time 0, before reset is applied, is never checked.
module mmio_regs_checker
  import overseer_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic [MmioIndexWidth-1:0]      cpu_index,
    input logic                           cpu_read_strobe,
    input logic                           cpu_write_strobe,
    input logic [               7:0]      cpu_write_data,
    input logic [               7:0]      cpu_read_data,
    input logic [MmioIndexWidth-1:0]      host_index,
    input logic                           host_read_strobe,
    input logic                           host_write_strobe,
    input logic [               7:0]      host_write_data,
    input logic [               7:0]      host_read_data,
    input logic                           host_write_lost,
    input logic [     MmioCount-1:0][7:0] value,
    input logic [     MmioCount-1:0]      write_event,
    input logic [     MmioCount-1:0]      read_event,
    input logic [               4:0]      field_addr,
    input logic [               7:0]      field_data,
    input logic                           field_strobe,
    input logic                           field_lost
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  logic                           cpu_in_range;
  logic                           host_in_range;
  logic                           field_in_range;
  logic [MmioIndexWidth-1:0]      field_index;
  logic                           same_cpu_host;
  logic                           host_lands;
  logic                           field_collides;
  logic                           field_lands;
  logic [     MmioCount-1:0]      cpu_writes;
  logic [     MmioCount-1:0]      host_writes;
  logic [     MmioCount-1:0]      field_writes;
  logic [     MmioCount-1:0]      cpu_reads;
  logic [     MmioCount-1:0]      host_reads;
  logic [     MmioCount-1:0][7:0] hold_mask;  // FF for each register no one writes

  assign cpu_in_range = 32'(cpu_index) < MmioCount;
  assign host_in_range = 32'(host_index) < MmioCount;
  assign field_in_range = field_addr >= SfrMmioFirst;  // SfrMmioLast is the largest 5-bit address
  assign field_index = MmioIndexWidth'(field_addr - SfrMmioFirst);
  assign same_cpu_host = cpu_write_strobe && host_write_strobe && host_in_range
      && (cpu_index == host_index);
  assign host_lands = host_write_strobe && host_in_range && !same_cpu_host;
  assign field_collides = field_strobe && field_in_range
      && ((cpu_write_strobe && (cpu_index == field_index))
      || (host_write_strobe && (host_index == field_index)));
  assign field_lands = field_strobe && field_in_range && !field_collides;

  // Per-register views of the strobes. The properties below take $past of
  // whole vectors only, outside any generate loop.
  always_comb begin
    for (int reg_index = 0; reg_index < MmioCount; reg_index++) begin
      cpu_writes[reg_index] = cpu_write_strobe && (32'(cpu_index) == reg_index);
      host_writes[reg_index] = host_write_strobe && (32'(host_index) == reg_index);
      field_writes[reg_index] = field_strobe && (32'(field_addr) == 32'(SfrMmioFirst) + reg_index);
      cpu_reads[reg_index] = cpu_read_strobe && (32'(cpu_index) == reg_index);
      host_reads[reg_index] = host_read_strobe && (32'(host_index) == reg_index);
      hold_mask[reg_index] = (cpu_writes[reg_index] || host_writes[reg_index]
          || field_writes[reg_index]) ? 8'h00 : 8'hFF;
    end
  end

  a_reset_clears :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> (value == '0) && (write_event == '0)
      && (read_event == '0) && !field_lost)
  else $error("mmio_regs: registers or pulses not cleared by reset");

  a_cpu_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    cpu_write_strobe && cpu_in_range |=> value[$past(
      cpu_index
  )] == $past(
      cpu_write_data
  ))
  else $error("mmio_regs: CPU write did not land");

  a_host_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) host_lands |=> value[$past(
      host_index
  )] == $past(
      host_write_data
  ))
  else $error("mmio_regs: host write without a CPU write to the register did not land");

  a_field_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) field_lands |=> value[$past(
      field_index
  )] == $past(
      field_data
  ))
  else $error("mmio_regs: field write without a CPU or host write to the register did not land");

  a_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ##1 ((value ^ $past(
      value
  )) & $past(
      hold_mask
  )) == '0)
  else $error("mmio_regs: a register changed without a write");

  a_write_lost :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) host_write_lost == same_cpu_host)
  else $error("mmio_regs: write_lost does not match a same-register CPU write");

  a_field_lost :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) field_collides |=> field_lost)
  else $error("mmio_regs: losing field write not signalled");

  a_field_lost_only_on_loss :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !field_collides |=> !field_lost)
  else $error("mmio_regs: field_lost without a losing field write");

  a_write_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ##1 write_event == $past(
      cpu_writes | host_writes
  ))
  else $error("mmio_regs: write_event differs from the CPU and host write strobes");

  a_read_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ##1 read_event == $past(
      cpu_reads | host_reads
  ))
  else $error("mmio_regs: read_event differs from the CPU and host read strobes");

  a_cpu_read_data :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    cpu_in_range |-> cpu_read_data == value[cpu_index])
  else $error("mmio_regs: CPU read data is not the indexed register");

  a_host_read_data :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    host_in_range |-> host_read_data == value[host_index])
  else $error("mmio_regs: host read data is not the indexed register");

  c_cpu_host_collision :
  cover property (@(posedge clk) disable iff (rst) same_cpu_host);
  c_field_collision :
  cover property (@(posedge clk) disable iff (rst) field_collides);
  c_all_three :
  cover property (@(posedge clk) disable iff (rst) same_cpu_host && field_collides);

endmodule

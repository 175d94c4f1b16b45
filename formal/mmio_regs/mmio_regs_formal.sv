// mmio_regs_formal: proof harness of mmio_regs with all three write ports
// free: a CPU write always lands, and the host's lost flag is high exactly
// when a CPU write hits the same register in the same clock.
module mmio_regs_formal
  import overseer_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic [MmioIndexWidth-1:0] cpu_index,
    input logic                      cpu_read_strobe,
    input logic                      cpu_write_strobe,
    input logic [     DataWidth-1:0] cpu_write_data,
    input logic [MmioIndexWidth-1:0] host_index,
    input logic                      host_read_strobe,
    input logic                      host_write_strobe,
    input logic [     DataWidth-1:0] host_write_data,
    input logic [               4:0] field_addr,
    input logic [     DataWidth-1:0] field_data,
    input logic                      field_strobe
);

  mmio_cpu_if cpu ();
  mmio_host_if host ();
  mmio_field_if field ();

  assign cpu.index          = cpu_index;
  assign cpu.read_strobe    = cpu_read_strobe;
  assign cpu.write_strobe   = cpu_write_strobe;
  assign cpu.write_data     = cpu_write_data;
  assign host.index         = host_index;
  assign host.read_strobe   = host_read_strobe;
  assign host.write_strobe  = host_write_strobe;
  assign host.write_data    = host_write_data;
  assign field.field_addr   = field_addr;
  assign field.field_data   = field_data;
  assign field.field_strobe = field_strobe;

  mmio_regs u_mmio_regs (
      .clk  (clk),
      .rst  (rst),
      .cpu  (cpu),
      .host (host),
      .field(field)
  );

  // The first clock is a reset clock; every clock after it is checked.
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

  // Indexes 10..15 and field addresses outside 22..31 select no register.
  logic cpu_in_range;
  logic host_in_range;
  logic same_register;
  logic field_collides;
  assign cpu_in_range = 32'(cpu_index) < MmioCount;
  assign host_in_range = 32'(host_index) < MmioCount;
  assign same_register = cpu_write_strobe && host_write_strobe && cpu_in_range &&
      (cpu_index == host_index);
  assign field_collides = field_strobe && (field_addr >= SfrMmioFirst) &&
      ((cpu_write_strobe && (32'(cpu_index) == 32'(field_addr - SfrMmioFirst))) ||
       (host_write_strobe && (32'(host_index) == 32'(field_addr - SfrMmioFirst))));

  logic                      prev_valid_q;
  logic                      prev_cpu_write_q;
  logic [MmioIndexWidth-1:0] prev_cpu_index_q;
  logic [     DataWidth-1:0] prev_cpu_data_q;
  logic                      prev_field_collides_q;

  always_ff @(posedge clk) begin
    prev_valid_q          <= checks_on;
    prev_cpu_write_q      <= cpu_write_strobe && cpu_in_range;
    prev_cpu_index_q      <= cpu_index;
    prev_cpu_data_q       <= cpu_write_data;
    prev_field_collides_q <= field_collides;
  end

  always_ff @(posedge clk) begin
    if (checks_on) begin
      a_host_lost_exact : assert (host.write_lost == same_register);
      if (prev_valid_q) begin
        a_cpu_wins :
        assert (!prev_cpu_write_q || (field.value[prev_cpu_index_q] == prev_cpu_data_q));
        a_field_lost_exact : assert (field.field_lost == prev_field_collides_q);
      end
    end
  end

endmodule

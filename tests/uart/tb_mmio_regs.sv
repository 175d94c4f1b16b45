// tb_mmio_regs: flat-port harness for mmio_regs; the CPU, host and field
// interfaces are driven and observed through plain ports.
module tb_mmio_regs (
    input  logic        clk,
    input  logic        rst,
    // CPU port
    input  logic [ 3:0] cpu_index,
    input  logic        cpu_read_strobe,
    input  logic        cpu_write_strobe,
    input  logic [ 7:0] cpu_write_data,
    output logic [ 7:0] cpu_read_data,
    // Host port
    input  logic [ 3:0] host_index,
    input  logic        host_read_strobe,
    input  logic        host_write_strobe,
    input  logic [ 7:0] host_write_data,
    output logic [ 7:0] host_read_data,
    output logic        host_write_lost,
    // Field side
    output logic [79:0] mmio_value,
    output logic [ 9:0] mmio_write_event,
    output logic [ 9:0] mmio_read_event,
    input  logic [ 4:0] field_addr,
    input  logic [ 7:0] field_data,
    input  logic        field_strobe,
    output logic        field_lost
);

  mmio_cpu_if mmio_cpu ();
  mmio_host_if mmio_host ();
  mmio_field_if mmio_field ();

  mmio_regs u_mmio_regs (
      .clk  (clk),
      .rst  (rst),
      .cpu  (mmio_cpu),
      .host (mmio_host),
      .field(mmio_field)
  );

  assign mmio_cpu.index          = cpu_index;
  assign mmio_cpu.read_strobe    = cpu_read_strobe;
  assign mmio_cpu.write_strobe   = cpu_write_strobe;
  assign mmio_cpu.write_data     = cpu_write_data;
  assign cpu_read_data           = mmio_cpu.read_data;

  assign mmio_host.index         = host_index;
  assign mmio_host.read_strobe   = host_read_strobe;
  assign mmio_host.write_strobe  = host_write_strobe;
  assign mmio_host.write_data    = host_write_data;
  assign host_read_data          = mmio_host.read_data;
  assign host_write_lost         = mmio_host.write_lost;

  assign mmio_value              = mmio_field.value;
  assign mmio_write_event        = mmio_field.write_event;
  assign mmio_read_event         = mmio_field.read_event;
  assign mmio_field.field_addr   = field_addr;
  assign mmio_field.field_data   = field_data;
  assign mmio_field.field_strobe = field_strobe;
  assign field_lost              = mmio_field.field_lost;

endmodule

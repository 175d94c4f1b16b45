// mmio_regs: the ten MMIO registers 22..31 with three write ports. On the
// same register in the same clock the CPU wins, then the host, then the field
// port. Reads are combinational; the event and field_lost pulses are
// registered and come in the first clock the written value is visible.
module mmio_regs
  import overseer_pkg::*;
(
    input logic              clk,
    input logic              rst,
          mmio_cpu_if.regs   cpu,
          mmio_host_if.regs  host,
          mmio_field_if.regs field
);

  logic [MmioCount-1:0][7:0] register_q;
  logic [MmioCount-1:0]      cpu_write;
  logic [MmioCount-1:0]      host_write;
  logic [MmioCount-1:0]      field_write;
  logic [MmioCount-1:0]      cpu_read;
  logic [MmioCount-1:0]      host_read;
  logic [MmioCount-1:0]      write_event_q;
  logic [MmioCount-1:0]      read_event_q;
  logic                      field_lost_q;

  // One-hot register selects; an index 10..15 or a field address outside
  // 22..31 selects nothing.
  always_comb begin
    for (int reg_index = 0; reg_index < MmioCount; reg_index++) begin
      cpu_write[reg_index] = cpu.write_strobe && (cpu.index == MmioIndexWidth'(reg_index));
      host_write[reg_index] = host.write_strobe && (host.index == MmioIndexWidth'(reg_index));
      field_write[reg_index] = field.field_strobe
          && (field.field_addr == (SfrMmioFirst + 5'(reg_index)));
      cpu_read[reg_index] = cpu.read_strobe && (cpu.index == MmioIndexWidth'(reg_index));
      host_read[reg_index] = host.read_strobe && (host.index == MmioIndexWidth'(reg_index));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      register_q <= '0;
    end else begin
      for (int reg_index = 0; reg_index < MmioCount; reg_index++) begin
        if (cpu_write[reg_index]) begin
          register_q[reg_index] <= cpu.write_data;
        end else if (host_write[reg_index]) begin
          register_q[reg_index] <= host.write_data;
        end else if (field_write[reg_index]) begin
          register_q[reg_index] <= field.field_data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_event_q <= '0;
      read_event_q  <= '0;
      field_lost_q  <= 1'b0;
    end else begin
      write_event_q <= cpu_write | host_write;
      read_event_q  <= cpu_read | host_read;
      field_lost_q  <= |(field_write & (cpu_write | host_write));
    end
  end

  // cmd_exec needs the verdict in the strobe clock to answer NakMmioLost.
  assign host.write_lost = |(host_write & cpu_write);

  always_comb begin
    cpu.read_data  = '0;
    host.read_data = '0;
    for (int reg_index = 0; reg_index < MmioCount; reg_index++) begin
      if (cpu.index == MmioIndexWidth'(reg_index)) begin
        cpu.read_data = register_q[reg_index];
      end
      if (host.index == MmioIndexWidth'(reg_index)) begin
        host.read_data = register_q[reg_index];
      end
    end
  end

  assign field.value       = register_q;
  assign field.write_event = write_event_q;
  assign field.read_event  = read_event_q;
  assign field.field_lost  = field_lost_q;

endmodule

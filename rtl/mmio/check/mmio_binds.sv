// mmio_binds: attaches the mmio_regs checker to every instance.
bind mmio_regs mmio_regs_checker u_mmio_regs_checker (
    .clk              (clk),
    .rst              (rst),
    .cpu_index        (cpu.index),
    .cpu_read_strobe  (cpu.read_strobe),
    .cpu_write_strobe (cpu.write_strobe),
    .cpu_write_data   (cpu.write_data),
    .cpu_read_data    (cpu.read_data),
    .host_index       (host.index),
    .host_read_strobe (host.read_strobe),
    .host_write_strobe(host.write_strobe),
    .host_write_data  (host.write_data),
    .host_read_data   (host.read_data),
    .host_write_lost  (host.write_lost),
    .value            (field.value),
    .write_event      (field.write_event),
    .read_event       (field.read_event),
    .field_addr       (field.field_addr),
    .field_data       (field.field_data),
    .field_strobe     (field.field_strobe),
    .field_lost       (field.field_lost)
);

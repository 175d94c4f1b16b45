// bridge_seq_props_bind: attaches the formal properties to bridge_seq.
bind bridge_seq bridge_seq_props #(
    .CMD_INDEX  (CMD_INDEX),
    .TARGETS    (TARGETS),
    .RETRY_LIMIT(RETRY_LIMIT)
) u_bridge_seq_props (
    .clk         (clk),
    .rst         (rst),
    .state_q     (state_q),
    .cmd_q       (cmd_q),
    .target      (addr_q[7:6]),
    .lost_q      (lost_q),
    .cmd_event   (mmio.cmd_event),
    .field_addr  (mmio.field_addr),
    .field_data  (mmio.field_data),
    .field_strobe(mmio.field_strobe),
    .field_lost  (mmio.field_lost),
    .bus_write   (bus.write),
    .bus_read    (bus.read)
);

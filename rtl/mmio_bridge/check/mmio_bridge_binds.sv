// mmio_bridge_binds: attaches the bridge's checkers to the top and to
// bridge_seq.
bind mmio_bridge mmio_bridge_checker #(
    .TARGETS(TARGETS)
) u_mmio_bridge_checker (
    .clk      (clk),
    .rst      (rst),
    .tgt_write(tgt_write),
    .tgt_read (tgt_read)
);

bind bridge_seq bridge_seq_checker #(
    .CMD_INDEX  (CMD_INDEX),
    .RDATA_INDEX(RDATA_INDEX),
    .TARGETS    (TARGETS),
    .RETRY_LIMIT(RETRY_LIMIT)
) u_bridge_seq_checker (
    .clk         (clk),
    .rst         (rst),
    .state_q     (state_q),
    .cmd_q       (cmd_q),
    .target      (addr_q[7:6]),
    .rdata_q     (rdata_q),
    .retry_q     (retry_q),
    .lost_q      (lost_q),
    .cmd_event   (mmio.cmd_event),
    .cmd_value   (mmio.cmd_value),
    .field_addr  (mmio.field_addr),
    .field_data  (mmio.field_data),
    .field_strobe(mmio.field_strobe),
    .field_lost  (mmio.field_lost),
    .bus_write   (bus.write),
    .bus_read    (bus.read),
    .bus_rdata   (bus.rdata),
    .status_lost (status_lost)
);

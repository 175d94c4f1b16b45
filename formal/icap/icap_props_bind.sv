// icap_props_bind: attaches the formal properties to icap_regs and
// icap_debounce.
bind icap_regs icap_regs_props #(
    .CHANNELS(CHANNELS)
) u_icap_regs_props (
    .clk         (clk),
    .rst         (rst),
    .time_value  (timebase.time_value),
    .event_valid (chan.event_valid),
    .event_level (chan.event_level),
    .cap_lo_read (cap_lo_read),
    .ack_bits    (ack_bits),
    .capture_load(capture_load),
    .irq_q       (irq_q),
    .pending_q   (pending_q),
    .mask_q      (mask_q),
    .full_q      (full_q),
    .overrun_q   (overrun_q),
    .cap_level_q (cap_level_q),
    .cap_q       (cap_q)
);

bind icap_debounce icap_debounce_props #(
    .CHANNELS(CHANNELS)
) u_icap_debounce_props (
    .clk           (clk),
    .rst           (rst),
    .tick          (timebase.tick),
    .sync_in       (sync_in),
    .chan_config   (link.chan_config),
    .debounce_ticks(link.debounce_ticks),
    .level_q       (level_q),
    .count_q       (count_q),
    .accept        (accept),
    .event_valid   (link.event_valid)
);

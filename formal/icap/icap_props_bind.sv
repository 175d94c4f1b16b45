// icap_props_bind: attaches the formal properties to icap_regs,
// icap_debounce and icap_fifo.
bind icap_regs icap_regs_props #(
    .CHANNELS(CHANNELS)
) u_icap_regs_props (
    .clk           (clk),
    .rst           (rst),
    .time_value    (timebase.time_value[CaptureWidth-1:0]),
    .event_valid   (chan.event_valid),
    .event_level   (chan.event_level),
    .cap_lo_read   (cap_lo_read),
    .ack_bits      (ack_bits),
    .capture_load  (capture_load),
    .irq_q         (irq_q),
    .pending_q     (pending_q),
    .mask_q        (mask_q),
    .full_q        (full_q),
    .overrun_q     (overrun_q),
    .cap_level_q   (cap_level_q),
    .cap_q         (cap_q),
    .event0_read   (event0_read),
    .fifo_not_empty(fifo.not_empty),
    .head_timestamp(fifo.head.timestamp),
    .entry_latch_q (entry_latch_q),
    .event_mask_q  (event_mask_q),
    .event_irq_q   (event_irq_q)
);

bind icap_fifo icap_fifo_props #(
    .CHANNELS   (CHANNELS),
    .EVENT_DEPTH(EVENT_DEPTH)
) u_icap_fifo_props (
    .clk        (clk),
    .rst        (rst),
    .time_value (timebase.time_value),
    .event_valid(chan.event_valid),
    .event_level(chan.event_level),
    .pop_request(link.pop_request),
    .clear      (link.clear),
    .lost_clear (link.lost_clear),
    .pop        (pop),
    .push       (push),
    .push_addr  (push_addr),
    .push_entry (push_entry),
    .read_ptr_q (read_ptr_q),
    .write_ptr_q(write_ptr_q),
    .count_q    (count_q),
    .lost_q     (lost_q),
    .head       (link.head)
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

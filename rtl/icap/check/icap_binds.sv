// icap_binds: attaches the overseer_icap checkers: the top with its register
// port and input synchronizer, the timebase, the debouncers, the registers,
// the event FIFO and its use of the multi-write-port RAM wrapper.
bind overseer_icap reg_port_checker #(
    .ADDR_WIDTH(IcapAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind overseer_icap overseer_icap_checker #(
    .CHANNELS(CHANNELS)
) u_overseer_icap_checker (
    .clk     (clk),
    .rst     (rst),
    .cap_in  (cap_in),
    .cap_sync(cap_sync)
);

bind icap_timebase icap_timebase_checker u_icap_timebase_checker (
    .clk             (clk),
    .rst             (rst),
    .prescale        (link.prescale),
    .prescale_count_q(prescale_count_q),
    .tick            (link.tick),
    .time_load       (link.time_load),
    .time_set        (link.time_set),
    .time_q          (time_q)
);

bind icap_debounce icap_debounce_checker #(
    .CHANNELS(CHANNELS)
) u_icap_debounce_checker (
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

bind icap_regs icap_regs_checker #(
    .CHANNELS(CHANNELS)
) u_icap_regs_checker (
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

bind icap_fifo icap_fifo_checker #(
    .CHANNELS   (CHANNELS),
    .EVENT_DEPTH(EVENT_DEPTH)
) u_icap_fifo_checker (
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

// The RAM wrapper has no reset of its own; its checker takes the user's.
bind icap_fifo ram_1rnw_flop_checker #(
    .DEPTH      (EVENT_DEPTH),
    .WRITE_PORTS(CHANNELS)
) u_ram_1rnw_flop_checker (
    .clk         (clk),
    .rst         (rst),
    .write_enable(push),
    .write_addr  (push_addr)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind overseer_icap reset_sync_checker #(
    .NAME("overseer_icap.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

// dualch_binds: attaches the overseer_dualch checkers: the top with its
// register port, synchronizers and outputs, the timebase, every filter, every
// pair state machine and the register file.
bind overseer_dualch reg_port_checker #(
    .ADDR_WIDTH(DualchAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind overseer_dualch overseer_dualch_checker #(
    .PAIRS(PAIRS)
) u_overseer_dualch_checker (
    .clk           (clk),
    .rst           (rst),
    .ch_a          (ch_a),
    .ch_b          (ch_b),
    .reset_btn     (reset_btn),
    .ch_a_sync     (ch_a_sync),
    .ch_b_sync     (ch_b_sync),
    .reset_btn_sync(reset_btn_sync),
    .pair_release  (pair_release),
    .pair_fault    (pair_fault),
    .pair_irq      (pair_irq)
);

bind dualch_timebase dualch_timebase_checker u_dualch_timebase_checker (
    .clk             (clk),
    .rst             (rst),
    .prescale        (link.prescale),
    .prescale_count_q(prescale_count_q),
    .tick            (link.tick)
);

bind dualch_debounce dualch_debounce_checker u_dualch_debounce_checker (
    .clk           (clk),
    .rst           (rst),
    .tick          (timebase.tick),
    .sync_in       (sync_in),
    .enabled       (pair.pair_config.enable),
    .debounce_ticks(pair.debounce_ticks),
    .level_q       (level_q),
    .count_q       (count_q),
    .accept        (accept)
);

bind dualch_pair dualch_pair_checker u_dualch_pair_checker (
    .clk          (clk),
    .rst          (rst),
    .tick         (timebase.tick),
    .pair_config  (link.pair_config),
    .disc_time    (link.disc_time),
    .rst_min      (link.rst_min),
    .rst_max      (link.rst_max),
    .config_write (link.config_write),
    .clear        (link.clear),
    .level_a      (link.level_a),
    .level_b      (link.level_b),
    .level_btn    (link.level_btn),
    .state_q      (state_q),
    .demand_seen_q(demand_seen_q),
    .cause_q      (cause_q),
    .disc_count_q (disc_count_q),
    .hold_count_q (hold_count_q),
    .btn_prev_q   (btn_prev_q),
    .release_q    (release_q),
    .fault_q      (fault_q),
    .state_change (link.state_change),
    .short_press  (link.short_press)
);

bind dualch_regs dualch_regs_checker #(
    .PAIRS(PAIRS)
) u_dualch_regs_checker (
    .clk          (clk),
    .rst          (rst),
    .lock_q       (lock_q),
    .prescale_q   (prescale_q),
    .config_q     (config_q),
    .debounce_q   (debounce_q),
    .disc_time_q  (disc_time_q),
    .rst_min_q    (rst_min_q),
    .rst_max_q    (rst_max_q),
    .config_write (config_write),
    .ack_bits     (ack_bits),
    .clear_bits   (clear_bits),
    .pending_q    (pending_q),
    .mask_q       (mask_q),
    .state_change (state_change),
    .short_press  (short_press),
    .pair_state   (pair_state),
    .short_count_q(short_count_q),
    .pair_irq     (pair_irq)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind overseer_dualch reset_sync_checker #(
    .NAME("overseer_dualch.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

// dualch_regs_bind: attaches the LOCK and interrupt properties to dualch_regs.
bind dualch_regs dualch_regs_props #(
    .PAIRS(PAIRS)
) u_dualch_regs_props (
    .clk         (clk),
    .rst         (rst),
    .lock_q      (lock_q),
    .prescale_q  (prescale_q),
    .config_q    (config_q),
    .debounce_q  (debounce_q),
    .disc_time_q (disc_time_q),
    .rst_min_q   (rst_min_q),
    .rst_max_q   (rst_max_q),
    .config_write(config_write),
    .ack_bits    (ack_bits),
    .pending_q   (pending_q),
    .mask_q      (mask_q),
    .state_change(state_change),
    .short_press (short_press),
    .pair_irq    (pair_irq)
);

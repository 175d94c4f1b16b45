// wdt_mon_props_bind: attaches the clock monitor's formal properties to
// wdt_clock_mon and wdt_regs.
bind wdt_clock_mon wdt_clock_mon_props u_wdt_clock_mon_props (
    .clk          (clk),
    .rst          (rst),
    .on           (link.on),
    .settings     (link.settings),
    .toggle_sync  (toggle_sync),
    .toggle_prev_q(toggle_prev_q),
    .timer_q      (timer_q),
    .count_q      (count_q),
    .last_count_q (last_count_q),
    .clock_fault  (link.clock_fault)
);

bind wdt_regs wdt_mon_regs_props u_wdt_mon_regs_props (
    .clk         (clk),
    .rst         (rst),
    .trip_q      (trip_q),
    .cause_q     (cause_q),
    .lock_q      (lock_q),
    .mon_on_q    (mon_on_q),
    .mon_config_q(mon_config_q),
    .clock_fault (mon.clock_fault)
);

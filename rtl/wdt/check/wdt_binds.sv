// wdt_binds: attaches the overseer_wdt checkers: the top with its register
// port, the register domain and the watchdog domain.
bind overseer_wdt reg_port_checker #(
    .ADDR_WIDTH(WdtAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind overseer_wdt overseer_wdt_checker u_overseer_wdt_checker (
    .clk            (clk),
    .cross_rst      (cross_rst),
    .wdt_clk        (wdt_clk),
    .wdt_rst        (wdt_rst),
    .wdt_cross_rst  (wdt_cross_rst),
    .bad_key_clk    (bad_key_to_wdt),
    .bad_key_wdt    (core_link.bad_key),
    .enable_strap   (enable_strap),
    .strap_wdt      (core_link.strap),
    .core_halted    (core_halted),
    .halted_wdt     (core_link.halted),
    .event_valid_clk(regs_link.event_valid),
    .event_word_clk (regs_link.event_word),
    .event_valid_wdt(core_link.event_valid),
    .event_word_wdt (core_link.event_word),
    .rst            (rst),
    .strap_clk      (regs_link.strap),
    .clock_toggle   (core_link.clock_toggle),
    .toggle_sync    (toggle_sync)
);

bind wdt_regs wdt_regs_checker u_wdt_regs_checker (
    .clk              (clk),
    .rst              (rst),
    .cross_rst        (cross_rst),
    .addr             (port.addr),
    .read             (port.read),
    .write            (port.write),
    .wdata            (port.wdata),
    .config_q         (config_q),
    .lock_q           (lock_q),
    .trip_q           (trip_q),
    .cause_q          (cause_q),
    .count_hi_q       (count_hi_q),
    .armed_q          (armed_q),
    .bad_key_q        (bad_key_q),
    .snapshot_tripped (snapshot_q.tripped),
    .snapshot_cause   (snapshot_q.cause),
    .snapshot_count_hi(snapshot_q.count[15:8]),
    .event_valid      (link.event_valid),
    .event_word       (link.event_word),
    .event_busy       (link.event_busy),
    .clock_fault      (mon.clock_fault),
    .mon_on_q         (mon_on_q),
    .mon_config_q     (mon_config_q),
    .mon_count_hi_q   (mon_count_hi_q),
    .last_count_hi    (mon.last_count[15:8])
);

bind wdt_clock_mon wdt_clock_mon_checker u_wdt_clock_mon_checker (
    .clk         (clk),
    .rst         (rst),
    .on          (link.on),
    .settings    (link.settings),
    .toggle_sync (toggle_sync),
    .timer_q     (timer_q),
    .count_q     (count_q),
    .last_count_q(last_count_q),
    .clock_fault (link.clock_fault)
);

bind wdt_core wdt_core_checker u_wdt_core_checker (
    .clk         (clk),
    .rst         (rst),
    .enabled_q   (enabled_q),
    .tripped_q   (tripped_q),
    .cause_q     (cause_q),
    .phase_q     (phase_q),
    .count_q     (count_q),
    .prescale_q  (prescale_q),
    .active_q    (active_q),
    .warn_q      (warn_q),
    .reset_req_q (reset_req_q),
    .frozen      (frozen),
    .event_valid (link.event_valid),
    .event_kind  (link.event_word.kind),
    .bad_key_sync(link.bad_key),
    .halted      (link.halted),
    .window_start(start_event || valid_service),
    .trip_events (trip_events)
);

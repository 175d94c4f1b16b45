// wdt_core_props_bind: attaches the formal properties to wdt_core.
bind wdt_core wdt_core_props u_wdt_core_props (
    .clk        (clk),
    .rst        (rst),
    .enabled_q  (enabled_q),
    .tripped_q  (tripped_q),
    .cause_q    (cause_q),
    .phase_q    (phase_q),
    .count_q    (count_q),
    .prescale_q (prescale_q),
    .active_q   (active_q),
    .event_valid(link.event_valid),
    .event_word (link.event_word),
    .bad_key    (link.bad_key),
    .halted     (link.halted)
);

// dualch_pair_bind: attaches the pair safety properties to every dualch_pair.
bind dualch_pair dualch_pair_props u_dualch_pair_props (
    .clk          (clk),
    .rst          (rst),
    .tick         (timebase.tick),
    .pair_config  (link.pair_config),
    .disc_time    (link.disc_time),
    .rst_max      (link.rst_max),
    .clear        (link.clear),
    .level_a      (link.level_a),
    .level_b      (link.level_b),
    .level_btn    (link.level_btn),
    .state_q      (state_q),
    .demand_seen_q(demand_seen_q),
    .cause_q      (cause_q),
    .disc_count_q (disc_count_q),
    .hold_count_q (hold_count_q),
    .release_q    (release_q),
    .fault_q      (fault_q)
);

// seq_lockstep_binds: attaches the input-delay checker to overseer_seq_lockstep.
bind overseer_seq_lockstep overseer_seq_lockstep_checker #(
    .DELAY(DELAY)
) u_overseer_seq_lockstep_checker (
    .clk         (clk),
    .pair_rst_n  (pair_rst_n),
    .shadow_rst_n(shadow_rst_n),
    .master_in   (master_in),
    .shadow_in   (shadow_in)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind overseer_seq_lockstep reset_sync_checker #(
    .NAME("overseer_seq_lockstep.u_reset_sync")
) u_reset_sync_checker (
    .clk        (u_reset_sync.clk),
    .rst_n_async(u_reset_sync.rst_n_async),
    .rst        (u_reset_sync.rst)
);

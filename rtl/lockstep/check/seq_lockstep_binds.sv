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

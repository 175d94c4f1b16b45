// host_reset_sync_binds: attaches reset_sync_checker to the sequencer's
// reset_sync: a reset that changes only at its clock's edges reaches every
// flop of the domain at one edge. Its own file: a bench that models a flop
// caught in an edge's window deposits into its flops off the edge.
bind overseer_seq_top reset_sync_checker #(
    .NAME("overseer_seq_top.u_reset_sync")
) u_reset_sync_checker (
    .clk        (u_reset_sync.clk),
    .rst_n_async(u_reset_sync.rst_n_async),
    .rst        (u_reset_sync.rst)
);

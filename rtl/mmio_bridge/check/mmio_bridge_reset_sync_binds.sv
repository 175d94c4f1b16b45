// mmio_bridge_reset_sync_binds: attaches reset_sync_checker to the bridge's
// reset_sync, so that its reset is seen to change only at clk edges. Its own
// file: the reset-window benches deposit into that flop off the edge, as a
// flop caught in an edge's window would, and leave it out.
bind mmio_bridge reset_sync_checker #(
    .NAME("mmio_bridge.u_reset_sync")
) u_reset_sync_checker (
    .clk        (u_reset_sync.clk),
    .rst_n_async(u_reset_sync.rst_n_async),
    .rst        (u_reset_sync.rst)
);

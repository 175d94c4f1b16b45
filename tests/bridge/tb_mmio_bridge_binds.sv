// tb_mmio_bridge_binds: attaches reset_sync_checker to the harness's
// reset_sync of the MMIO registers' reset.
bind tb_mmio_bridge reset_sync_checker #(
    .NAME("tb_mmio_bridge.u_reset_sync")
) u_reset_sync_checker (
    .clk        (u_reset_sync.clk),
    .rst_n_async(u_reset_sync.rst_n_async),
    .rst        (u_reset_sync.rst)
);

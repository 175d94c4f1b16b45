// tb_cdc_handshake_binds: attaches reset_sync_checker to the harness's two
// reset_syncs, which assert at once as the handshake takes them.
bind tb_cdc_handshake reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("tb_cdc_handshake.u_src_reset_sync")
) u_src_reset_sync_checker (
    .clk        (u_src_reset_sync.clk),
    .rst_n_async(u_src_reset_sync.rst_n_async),
    .rst        (u_src_reset_sync.rst)
);

bind tb_cdc_handshake reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("tb_cdc_handshake.u_dst_reset_sync")
) u_dst_reset_sync_checker (
    .clk        (u_dst_reset_sync.clk),
    .rst_n_async(u_dst_reset_sync.rst_n_async),
    .rst        (u_dst_reset_sync.rst)
);

// wdt_reset_sync_binds: attaches reset_sync_checker to each reset_sync of
// overseer_wdt, so that each domain's reset is seen to change only at its
// clock's edges. Its own file: a bench that models a flop caught in an edge's
// window deposits into these flops off the edge, and leaves it out.
bind overseer_wdt reset_sync_checker #(
    .NAME("overseer_wdt.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

bind overseer_wdt reset_sync_checker #(
    .NAME("overseer_wdt.u_wdt_rst_sync")
) u_wdt_rst_sync_checker (
    .clk        (u_wdt_rst_sync.clk),
    .rst_n_async(u_wdt_rst_sync.rst_n_async),
    .rst        (u_wdt_rst_sync.rst)
);

bind overseer_wdt reset_sync_checker #(
    .NAME("overseer_wdt.u_wdt_rst_clk_sync")
) u_wdt_rst_clk_sync_checker (
    .clk        (u_wdt_rst_clk_sync.clk),
    .rst_n_async(u_wdt_rst_clk_sync.rst_n_async),
    .rst        (u_wdt_rst_clk_sync.rst)
);

bind overseer_wdt reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("overseer_wdt.u_cdc_rst_sync")
) u_cdc_rst_sync_checker (
    .clk        (u_cdc_rst_sync.clk),
    .rst_n_async(u_cdc_rst_sync.rst_n_async),
    .rst        (u_cdc_rst_sync.rst)
);

bind overseer_wdt reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("overseer_wdt.u_wdt_cross_rst_sync")
) u_wdt_cross_rst_sync_checker (
    .clk        (u_wdt_cross_rst_sync.clk),
    .rst_n_async(u_wdt_cross_rst_sync.rst_n_async),
    .rst        (u_wdt_cross_rst_sync.rst)
);

// lockstep_selftest_props_bind: attaches the injection properties to lockstep_selftest.
bind lockstep_selftest lockstep_selftest_props #(
    .GROUPS      (GROUPS),
    .GROUP_WIDTHS(GROUP_WIDTHS),
    .TOTAL_WIDTH (lockstep_pkg::total_width(GROUP_WIDTHS, GROUPS))
) u_lockstep_selftest_props (
    .clk     (clk),
    .rst     (rst),
    .busy_q  (busy_q),
    .inject_q(inject_q),
    .group_q (group_q),
    .bit_q   (bit_q),
    .mask    (inject.mask),
    .expected(expected)
);

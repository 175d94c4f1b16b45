// lockstep_binds: attaches the lockstep_cmp checkers: the register port and
// the comparator with its self-test.
bind lockstep_cmp reg_port_checker #(
    .ADDR_WIDTH(LockstepAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind lockstep_cmp lockstep_cmp_checker #(
    .GROUPS      (GROUPS),
    .GROUP_WIDTHS(GROUP_WIDTHS),
    .DELAY       (DELAY),
    .TOTAL_WIDTH (TOTAL_WIDTH)
) u_lockstep_cmp_checker (
    .clk           (clk),
    .rst           (rst),
    .master_data   (master_data),
    .shadow_data   (shadow_data),
    .master_q      (u_compare.master_q),
    .shadow_operand(u_compare.shadow_data),
    .master_rst    (master_rst),
    .shadow_rst    (shadow_rst),
    .comparing     (status_link.comparing),
    .mask          (inject_link.mask),
    .expected      (inject_link.expected),
    .detected      (inject_link.detected),
    .error         (status_link.error),
    .syndrome      (status_link.syndrome),
    .st_start      (status_link.st_start),
    .st_busy       (status_link.st_busy),
    .st_done       (status_link.st_done),
    .st_last_fail  (status_link.st_last_fail),
    .st_abort      (status_link.st_abort),
    .st_error      (status_link.st_error),
    .st_syndrome   (status_link.st_syndrome)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind lockstep_cmp reset_sync_checker #(
    .NAME("lockstep_cmp.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

bind lockstep_cmp reset_sync_checker #(
    .NAME("lockstep_cmp.u_master_rst_sync")
) u_master_rst_sync_checker (
    .clk        (u_master_rst_sync.clk),
    .rst_n_async(u_master_rst_sync.rst_n_async),
    .rst        (u_master_rst_sync.rst)
);

bind lockstep_cmp reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("lockstep_cmp.u_shadow_rst_sync")
) u_shadow_rst_sync_checker (
    .clk        (u_shadow_rst_sync.clk),
    .rst_n_async(u_shadow_rst_sync.rst_n_async),
    .rst        (u_shadow_rst_sync.rst)
);

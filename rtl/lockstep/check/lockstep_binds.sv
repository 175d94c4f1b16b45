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

// safe_out_props_bind: attaches the formal properties to overseer_safe_out,
// its output control and its register file.
bind overseer_safe_out safe_out_top_props #(
    .OUTPUTS   (OUTPUTS),
    .SAFE_VALUE(SAFE_VALUE)
) u_safe_out_top_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst       (rst),
    .safe_req_n(safe_req_n),
    .safe_state(safe_state),
    .out_drive (out_drive)
);

bind safe_out_ctrl safe_out_ctrl_props #(
    .OUTPUTS   (OUTPUTS),
    .SAFE_VALUE(SAFE_VALUE)
) u_safe_out_ctrl_props (
    .clk          (clk),
    .rst          (rst),
    .safe_q       (safe_q),
    .active       (active),
    .command_q    (command_q),
    .out_q        (out_q),
    .settle_q     (settle_q),
    .settle_time  (link.timing.settle),
    .pulse_q      (pulse_q),
    .slot_q       (slot_q),
    .readback_sync(readback_sync),
    .wdt_trip_sync(wdt_trip_sync),
    .lockstep_sync(lockstep_sync),
    .safe_req_sync(safe_req_sync),
    .unlock       (link.unlock)
);

bind safe_out_regs safe_out_regs_props u_safe_out_regs_props (
    .clk    (clk),
    .addr   (port.addr),
    .wdata  (port.wdata),
    .write  (port.write),
    .armed_q(armed_q),
    .safe   (link.safe),
    .settled(link.settled),
    .active (link.active),
    .unlock (link.unlock)
);

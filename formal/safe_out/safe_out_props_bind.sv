// safe_out_props_bind: attaches the formal properties to overseer_safe_out,
// its output control, its register file and the safe request's capture.
bind overseer_safe_out safe_out_top_props #(
    .OUTPUTS   (OUTPUTS),
    .SAFE_VALUE(SAFE_VALUE)
) u_safe_out_top_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst       (rst),
    .gate_rst  (gate_rst),
    .safe_req_n(safe_req_n),
    .safe_state(safe_state),
    .out_drive (out_drive)
);

bind safe_out_ctrl safe_out_ctrl_props #(
    .OUTPUTS     (OUTPUTS),
    .SAFE_VALUE  (SAFE_VALUE),
    .FAULT_INPUTS(FAULT_INPUTS)
) u_safe_out_ctrl_props (
    .clk          (clk),
    .rst          (rst),
    .safe_q       (safe_q),
    .active       (active),
    .cause_q      (cause_q),
    .fault_cause_q(fault_cause_q),
    .fault_sync   (fault_sync),
    .sw_request   (link.sw_request),
    .command_q    (command_q),
    .out_q        (out_q),
    .settle_q     (settle_q.ticks),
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

bind async_pulse_catch safe_out_catch_props u_safe_out_catch_props (
    .clk      (clk),
    .rst      (rst),
    .pulse_n  (pulse_n),
    .held     (held),
    .capture_q(capture_q),
    .clear    (clear),
    .caught   (caught)
);

// safe_out_binds: attaches the overseer_safe_out checkers: the top with its
// register port, the output control and the register file.
bind overseer_safe_out reg_port_checker #(
    .ADDR_WIDTH(SafeOutAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind overseer_safe_out overseer_safe_out_checker #(
    .OUTPUTS     (OUTPUTS),
    .SAFE_VALUE  (SAFE_VALUE),
    .FAULT_INPUTS(FAULT_INPUTS)
) u_overseer_safe_out_checker (
    .clk           (clk),
    .rst           (rst),
    .gate_rst      (gate_rst),
    .out_drive     (out_drive),
    .safe_state    (safe_state),
    .safe_req_n    (safe_req_n),
    .readback      (readback),
    .readback_sync (readback_sync),
    .wdt_trip      (wdt_trip),
    .wdt_trip_sync (wdt_trip_sync),
    .lockstep_error(lockstep_error),
    .lockstep_sync (lockstep_sync),
    .fault_in      (fault_in),
    .fault_sync    (fault_sync)
);

bind safe_out_ctrl safe_out_ctrl_checker #(
    .OUTPUTS     (OUTPUTS),
    .SAFE_VALUE  (SAFE_VALUE),
    .FAULT_INPUTS(FAULT_INPUTS)
) u_safe_out_ctrl_checker (
    .clk             (clk),
    .rst             (rst),
    .safe_q          (safe_q),
    .cause_q         (cause_q),
    .active          (active),
    .fault_cause_q   (fault_cause_q),
    .fault_sync      (fault_sync),
    .sw_request      (link.sw_request),
    .rb_fault_q      (rb_fault_q),
    .tp_fault_q      (tp_fault_q),
    .command_q       (command_q),
    .out_q           (out_q),
    .settle_q        (settle_q.ticks),
    .settle_time     (link.timing.settle),
    .prescale        (link.timing.prescale),
    .pulse_prescale_q(pulse_timer_q.prescale),
    .slot_prescale_q (slot_timer_q.prescale),
    .pulse_q         (pulse_q),
    .slot_q          (slot_q),
    .tp_enable       (link.tp_enable),
    .readback_sync   (readback_sync),
    .wdt_trip_sync   (wdt_trip_sync),
    .lockstep_sync   (lockstep_sync),
    .safe_req_sync   (safe_req_sync),
    .unlock          (link.unlock)
);

bind safe_out_regs safe_out_regs_checker #(
    .OUTPUTS(OUTPUTS)
) u_safe_out_regs_checker (
    .clk          (clk),
    .rst          (rst),
    .addr         (port.addr),
    .wdata        (port.wdata),
    .write        (port.write),
    .armed_q      (armed_q),
    .timing_q     (timing_q),
    .tp_enable_q  (tp_enable_q),
    .safe         (link.safe),
    .settled      (link.settled),
    .active       (link.active),
    .unlock       (link.unlock),
    .command_write(link.command_write)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind overseer_safe_out reset_sync_checker #(
    .NAME("overseer_safe_out.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

bind overseer_safe_out reset_sync_checker #(
    .ASSERT_AT_ONCE(1'b1),
    .NAME          ("overseer_safe_out.u_gate_rst_sync")
) u_gate_rst_sync_checker (
    .clk        (u_gate_rst_sync.clk),
    .rst_n_async(u_gate_rst_sync.rst_n_async),
    .rst        (u_gate_rst_sync.rst)
);

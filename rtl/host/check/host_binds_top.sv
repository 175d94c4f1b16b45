// host_binds_top: attaches host_init_checker to the sequencer top. The
// initialization status is taken from the core by its hierarchical path, so
// that no port exists for the checker alone; the requests come from
// cmd_exec's own drivers, as the core benches force the dbg_if nets.
bind overseer_seq_top host_init_checker #(
    .RAM_BANKS(RAM_BANKS),
    .BAUD_DIV (BAUD_DIV)
) u_host_init_checker (
    .clk          (clk),
    .rst          (rst),
    .ram_init_busy(u_core.ctrl_bus.ram_init_busy),
    .cmd_valid    (host_command.valid),
    .cmd_error    (host_command.error),
    .run_req      (u_cmd_exec.run_req_q),
    .step_req     (u_cmd_exec.step_req_q),
    .reg_write    (dbg.reg_write),
    .ram_write    (dbg.ram_write)
);

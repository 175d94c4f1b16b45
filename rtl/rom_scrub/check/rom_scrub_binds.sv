// rom_scrub_binds: attaches the overseer_rom_scrub checkers: the top with its
// register port and memory pins, the slot unit, the pass logic, the CRC unit
// and the registers.
bind overseer_rom_scrub reg_port_checker #(
    .ADDR_WIDTH(ScrubAddrWidth)
) u_reg_port_checker (
    .clk  (clk),
    .rst  (rst),
    .addr (reg_addr),
    .wdata(reg_wdata),
    .write(reg_write),
    .read (reg_read),
    .rdata(reg_rdata)
);

bind overseer_rom_scrub overseer_rom_scrub_checker u_overseer_rom_scrub_checker (
    .clk         (clk),
    .rst         (rst),
    .rom_addr    (rom_addr),
    .rom_re      (rom_re),
    .rom_we      (rom_we),
    .rom_wdata   (rom_wdata),
    .rom_data    (rom_data),
    .core_running(core_running),
    .mem_addr    (mem_addr),
    .mem_re      (mem_re),
    .mem_we      (mem_we),
    .mem_wdata   (mem_wdata),
    .mem_data    (mem_data),
    .pass_done   (pass_done),
    .select      (u_slot.select),
    .word_enter  (crc_link.word_enter),
    .word        (crc_link.word),
    .pass_abort  (crc_link.pass_abort)
);

bind rom_scrub_slot rom_scrub_slot_checker u_rom_scrub_slot_checker (
    .clk         (clk),
    .rst         (rst),
    .rom_re      (rom_re),
    .core_running(core_running),
    .mem_addr    (mem_addr),
    .mem_re      (mem_re),
    .mem_data    (mem_data),
    .phase_q     (phase_q),
    .select      (select),
    .first_ok_q  (first_ok_q),
    .word_valid_q(word_valid_q),
    .word_q      (word_q),
    .read_want   (link.read_want),
    .read_addr   (link.read_addr)
);

bind rom_scrub_pass rom_scrub_pass_checker u_rom_scrub_pass_checker (
    .clk        (clk),
    .rst        (rst),
    .rom_we     (rom_we),
    .state_q    (state_q),
    .addr_q     (addr_q),
    .last_q     (last_q),
    .gap_count_q(gap_count_q),
    .word_valid (read_link.word_valid),
    .word_enter (crc.word_enter),
    .pass_last  (crc.pass_last),
    .start_addr (cfg.start_addr),
    .end_addr   (cfg.end_addr),
    .range_err  (cfg.range_err)
);

bind rom_scrub_crc rom_scrub_crc_checker u_rom_scrub_crc_checker (
    .clk         (clk),
    .rst         (rst),
    .crc_q       (crc_q),
    .end_stage_q (end_stage_q),
    .selftest_q  (selftest_q),
    .word_in     (word_in),
    .word_enter  (link.word_enter),
    .word        (link.word),
    .pass_last   (link.pass_last),
    .pass_abort  (link.pass_abort),
    .selftest_arm(link.selftest_arm)
);

bind rom_scrub_regs rom_scrub_regs_checker u_rom_scrub_regs_checker (
    .clk         (clk),
    .rst         (rst),
    .lock_q      (lock_q),
    .learn_q     (learn_q),
    .cont_q      (cont_q),
    .error_q     (error_q),
    .crc_error_q (crc_error_q),
    .pass_done_q (pass_done_q),
    .gap_q       (gap_q),
    .start_q     (start_q),
    .end_q       (end_q),
    .ref_q       (ref_q),
    .result_q    (result_q),
    .count_q     (count_q),
    .end_stage   (crc.end_stage),
    .final_crc   (crc.final_crc),
    .mismatch    (mismatch),
    .write_locked(write_locked)
);

// Each reset_sync's output against its pin's timing: a reset that changes
// only at its clock's edges reaches every flop of the domain at one edge.
bind overseer_rom_scrub reset_sync_checker #(
    .NAME("overseer_rom_scrub.u_rst_sync")
) u_rst_sync_checker (
    .clk        (u_rst_sync.clk),
    .rst_n_async(u_rst_sync.rst_n_async),
    .rst        (u_rst_sync.rst)
);

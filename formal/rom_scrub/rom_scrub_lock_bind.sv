// rom_scrub_lock_bind: attaches the LOCK and ERROR properties to rom_scrub_regs.
bind rom_scrub_regs rom_scrub_lock_props u_rom_scrub_lock_props (
    .clk        (clk),
    .rst        (rst),
    .lock_q     (lock_q),
    .learn_q    (learn_q),
    .cont_q     (cont_q),
    .error_q    (error_q),
    .crc_error_q(crc_error_q),
    .gap_q      (gap_q),
    .start_q    (start_q),
    .end_q      (end_q),
    .ref_q      (ref_q)
);

// rom_scrub_cut_bind: attaches the cut-word properties to overseer_rom_scrub.
bind overseer_rom_scrub rom_scrub_cut_props u_rom_scrub_cut_props (
    .clk           (clk),
    .rst           (rst),
    .mem_addr      (mem_addr),
    .mem_re        (mem_re),
    .mem_data      (mem_data),
    .select        (u_slot.select),
    .word_enter    (crc_link.word_enter),
    .word          (crc_link.word),
    .pass_abort    (crc_link.pass_abort),
    .selftest_armed(crc_link.selftest_armed),
    .crc_input     (u_crc.word_in)
);

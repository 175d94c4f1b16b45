// rom_scrub_select_bind: attaches the select-rule properties to overseer_rom_scrub.
bind overseer_rom_scrub rom_scrub_select_props u_rom_scrub_select_props (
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
    .select      (u_slot.select)
);

// scrub_system_binds: attaches the fetch monitor to the system harness.
bind tb_scrub_system scrub_fetch_monitor u_fetch_monitor (
    .clk         (clk),
    .clear       (monitor_clear),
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
    .mem_data    (mem_data)
);

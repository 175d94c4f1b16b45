bind rom_scrub_pass rom_scrub_pass_state_props u_rom_scrub_pass_state_props (
    .clk    (clk),
    .state_q(state_q)
);

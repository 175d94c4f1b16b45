# overseer_rom_scrub sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/reset_sync.sv
rtl/rom_scrub/rom_scrub_pkg.sv
rtl/rom_scrub/rom_scrub_read_if.sv
rtl/rom_scrub/rom_scrub_cfg_if.sv
rtl/rom_scrub/rom_scrub_crc_if.sv
rtl/rom_scrub/rom_scrub_slot.sv
rtl/rom_scrub/rom_scrub_pass.sv
rtl/rom_scrub/rom_scrub_crc.sv
rtl/rom_scrub/rom_scrub_regs.sv
rtl/rom_scrub/overseer_rom_scrub.sv

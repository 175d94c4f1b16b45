# overseer_rom_scrub checkers and their bind file
-f rtl/regport/check.f
-f rtl/lib/reset_sync_check.f
rtl/rom_scrub/check/overseer_rom_scrub_checker.sv
rtl/rom_scrub/check/rom_scrub_slot_checker.sv
rtl/rom_scrub/check/rom_scrub_pass_checker.sv
rtl/rom_scrub/check/rom_scrub_crc_checker.sv
rtl/rom_scrub/check/rom_scrub_regs_checker.sv
rtl/rom_scrub/check/rom_scrub_binds.sv

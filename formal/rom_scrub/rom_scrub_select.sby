# The select rule on overseer_rom_scrub: the select is never 1 in a clock with
# rom_re, rom_we or core_running = 0, in the clock after rom_re or in a clock
# after an edge in reset, and every memory pin then carries the sequencer's
# value: k-induction with every input free after an initial reset. Run from
# this directory:
# sby -f rom_scrub_select.sby
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top overseer_rom_scrub reg_port_pkg.sv reg_port_if.sv reset_sync.sv rom_scrub_pkg.sv rom_scrub_read_if.sv rom_scrub_cfg_if.sv rom_scrub_crc_if.sv rom_scrub_slot.sv rom_scrub_pass.sv rom_scrub_crc.sv rom_scrub_regs.sv overseer_rom_scrub.sv rom_scrub_select_props.sv rom_scrub_select_bind.sv
prep -top overseer_rom_scrub

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/lib/reset_sync.sv
../../rtl/rom_scrub/rom_scrub_pkg.sv
../../rtl/rom_scrub/rom_scrub_read_if.sv
../../rtl/rom_scrub/rom_scrub_cfg_if.sv
../../rtl/rom_scrub/rom_scrub_crc_if.sv
../../rtl/rom_scrub/rom_scrub_slot.sv
../../rtl/rom_scrub/rom_scrub_pass.sv
../../rtl/rom_scrub/rom_scrub_crc.sv
../../rtl/rom_scrub/rom_scrub_regs.sv
../../rtl/rom_scrub/overseer_rom_scrub.sv
rom_scrub_select_props.sv
rom_scrub_select_bind.sv

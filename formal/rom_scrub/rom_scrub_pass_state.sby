# rom_scrub_pass's state register holds a named state after the first clock
# edge, from any initial state with every input free (PDR): the proof behind
# the coverage exclusion of the pass state case's default arm.
# Run from this directory: sby -f rom_scrub_pass_state.sby
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top overseer_rom_scrub reg_port_pkg.sv reg_port_if.sv reset_sync.sv rom_scrub_pkg.sv rom_scrub_read_if.sv rom_scrub_cfg_if.sv rom_scrub_crc_if.sv rom_scrub_slot.sv rom_scrub_pass.sv rom_scrub_crc.sv rom_scrub_regs.sv overseer_rom_scrub.sv rom_scrub_pass_state_props.sv rom_scrub_pass_state_bind.sv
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
rom_scrub_pass_state_props.sv
rom_scrub_pass_state_bind.sv

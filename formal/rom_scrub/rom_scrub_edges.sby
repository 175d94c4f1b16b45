# The memory pins of overseer_rom_scrub move only at clock edges: with clk,
# rst_n and every other input free in every formal step (multiclock), from any
# initial state, mem_addr and mem_re change only in a step with a clk rise or
# with a change of rom_addr, rom_re, rom_we or core_running, so an asynchronous
# fall of rst_n never moves them between two edges; k-induction. cover reaches
# such a fall in a stolen read from an initial reset. The wrapper is read with
# read_verilog, which has $global_clock. Run from this directory:
# sby -f rom_scrub_edges.sby [task]
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top overseer_rom_scrub reg_port_pkg.sv reg_port_if.sv reset_sync.sv rom_scrub_pkg.sv rom_scrub_read_if.sv rom_scrub_cfg_if.sv rom_scrub_crc_if.sv rom_scrub_slot.sv rom_scrub_pass.sv rom_scrub_crc.sv rom_scrub_regs.sv overseer_rom_scrub.sv
prove: read_verilog -formal -sv rom_scrub_edges_formal.sv
cover: read_verilog -formal -sv -DCOVER rom_scrub_edges_formal.sv
logger -werror "Resizing cell port"
prep -top rom_scrub_edges_formal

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
rom_scrub_edges_formal.sv

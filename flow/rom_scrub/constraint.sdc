# Timing constraints of overseer_rom_scrub: one clock, 36.864 MHz (27.127 ns), and the
# shim's share of the sequencer's program-memory budget (program-memory scrubber chapter,
# "Timing budget"; four-phase cycle chapter, "External timing budget").
current_design overseer_rom_scrub

set clk_period 27.127
set io_fraction 0.25
# The shim's budget in each direction: 0.125 of the period (3.391 ns).
set shim_fraction 0.125

create_clock -name clk -period $clk_period [get_ports clk]

# Register port and the status outputs: a quarter of the period outside the
# block, as for every companion block.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk \
  [get_ports {reg_addr[*] reg_wdata[*] reg_write reg_read}]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk \
  [get_ports {reg_rdata[*] crc_error pass_done}]

# Sequencer side to memory side. The memory keeps the sequencer's budget: its
# address, read enable and write signals valid at its pins 0.75 period after
# the edge that starts an access (output delay 0.25 period). With the shim in
# between, the sequencer's rom_addr, rom_re, rom_we, rom_wdata and
# core_running are valid at the shim's pins 0.625 period after that edge, so
# the pass-through (one multiplexer level, and SELECT's drop) gets 0.125
# period; the shim's own stolen-read address, from its registers, is held to
# the same 0.75 period.
set_input_delay [expr {$clk_period * (1.0 - $io_fraction - $shim_fraction)}] -clock clk \
  [get_ports {rom_addr[*] rom_re rom_we rom_wdata[*] core_running}]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk \
  [get_ports {mem_addr[*] mem_re mem_we mem_wdata[*]}]

# Memory side to sequencer side: mem_data arrives 1.25 periods after the edge
# that starts the read and is used only at the end of the second clock, by
# the sequencer (a fetch or host read) and by the shim's word register (its
# stolen read, the same two-clock timing): a two-cycle path, as in the
# sequencer's constraints. rom_data must reach the sequencer 1.375 periods
# after the edge (0.625 period before its capture), so the wire through the
# shim gets 0.125 period. Hold stays at the launch edge: the address is held
# until the edge that ends the second clock.
set_input_delay [expr {$clk_period * 1.25}] -clock clk [get_ports {mem_data[*]}]
set_output_delay [expr {$clk_period * (1.0 - $io_fraction - $shim_fraction)}] -clock clk \
  [get_ports {rom_data[*]}]
set_multicycle_path -setup 2 -from [get_ports {mem_data[*]}]
set_multicycle_path -hold 1 -from [get_ports {mem_data[*]}]

# rst_n is asynchronous: it enters only through reset_sync, so no timing
# relation to clk exists to check at its first stage; its input delay is unused.
set_input_delay 0.0 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

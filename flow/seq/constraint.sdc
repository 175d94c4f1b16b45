# Timing constraints of overseer_seq_top: one clock, 36.864 MHz (27.127 ns).
current_design overseer_seq_top

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block:
# field port inputs, status, MMIO and program-memory outputs, uart_txd.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# Program-memory read (specification, four-phase cycle): rom_addr is
# registered at the edge that starts Q1 and held for two clocks; rom_data is
# captured only at the end of the second clock, by the instruction register
# and the Q3 RAM address register (both loaded at the edge ending Q2) and by
# the host's PROG_READ sample (the end of its second clock). So rom_data has
# two periods from the address edge: a two-cycle path. The outside gets
# 1.25 periods from that edge: an asynchronous memory has rom_addr at its
# pins 0.75 period after the edge (the output delay above) plus half a
# period of access time; a synchronous memory takes the address at the end
# of Q1 and has a quarter period clock-to-output. Hold stays at the launch
# edge (the address of the previous read is held until the edge).
set_input_delay [expr {$clk_period * 1.25}] -clock clk [get_ports {rom_data[*]}]
set_multicycle_path -setup 2 -from [get_ports {rom_data[*]}]
set_multicycle_path -hold 1 -from [get_ports {rom_data[*]}]

# rst_n, uart_rxd, irq and boot_halt are asynchronous: each enters through a
# two-flop synchronizer (reset_sync or sync_2ff), so no timing relation to
# clk exists to check at the first stage; their input delay above is unused.
set_false_path -from [get_ports {rst_n uart_rxd irq[*] boot_halt}]

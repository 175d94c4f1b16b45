# Timing constraints of overseer_seq_lockstep: one clock, 36.864 MHz (27.127 ns).
current_design overseer_seq_lockstep

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# sequencer's field port, status, MMIO and program-memory pins (driven by the
# master only) and the comparator's register port and error outputs.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# Program-memory read, as for overseer_seq_top (specification, four-phase
# cycle, external timing budget): the master's rom_addr is registered at the
# edge that starts Q1 and rom_data is used only at the end of the second clock
# (its instruction register, Q3 RAM address register and PROG_READ sample).
# The shadow's copy of rom_data passes the input delay line, whose first stage
# loads it every clock; the shadow uses only the word loaded at the master's
# Q2 end (DELAY clocks later it is the shadow's own Q2 end), the other loads
# are discarded, so that stage is a two-cycle path as well.
set_input_delay [expr {$clk_period * 1.25}] -clock clk [get_ports {rom_data[*]}]
set_multicycle_path -setup 2 -from [get_ports {rom_data[*]}]
set_multicycle_path -hold 1 -from [get_ports {rom_data[*]}]

# rst_n, uart_rxd, irq and boot_halt are asynchronous: each enters through the
# pair's one reset_sync or sync_2ff stage, so no timing relation to clk exists
# to check at the first stage; their input delay above is unused.
set_false_path -from [get_ports {rst_n uart_rxd irq[*] boot_halt}]

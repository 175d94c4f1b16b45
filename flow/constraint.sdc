# Timing constraints of overseer_seq_top: one clock, 36.864 MHz.
current_design overseer_seq_top

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Synchronous ports (program memory, field port, status and MMIO outputs)
# get a quarter of the period outside the block.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n, uart_rxd, irq and boot_halt are asynchronous: each enters through a
# two-flop synchronizer (reset_sync or sync_2ff), so no timing relation to clk
# exists to check at the first stage.
set_false_path -from [get_ports {rst_n uart_rxd irq[*] boot_halt}]

# Timing constraints of mmio_bridge: one clock, 36.864 MHz (27.127 ns).
current_design mmio_bridge

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# sequencer's MMIO and field-port pins and the targets' register ports.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n is asynchronous: it enters only through reset_sync, so no timing
# relation to clk exists to check at its first stage; its input delay is unused.
set_false_path -from [get_ports rst_n]

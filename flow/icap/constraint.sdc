# Timing constraints of overseer_icap: one clock, 36.864 MHz (27.127 ns).
current_design overseer_icap

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# register port and the interrupt outputs.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n and the capture inputs are asynchronous: rst_n enters only through
# reset_sync and each cap_in bit only through a sync_2ff, so no timing relation
# to clk exists to check at the first stage; their input delay is unused.
set_false_path -from [get_ports {rst_n cap_in[*]}]

# Timing constraints of lockstep_cmp: one clock, 36.864 MHz (27.127 ns).
current_design lockstep_cmp

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# register port, the compared outputs of both copies and the error outputs.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n, master_rst_n and shadow_rst_n are asynchronous: each enters only
# through its own reset_sync, so no timing relation to clk exists to check at
# the first stage; their input delay above is unused.
set_false_path -from [get_ports {rst_n master_rst_n shadow_rst_n}]

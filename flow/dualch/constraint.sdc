# Timing constraints of overseer_dualch: one clock, 36.864 MHz (27.127 ns).
current_design overseer_dualch

set clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# register port and the per-pair release, fault and interrupt outputs.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n and the contact and reset-button inputs are asynchronous: rst_n enters
# only through reset_sync and each ch_a, ch_b and reset_btn bit only through
# its own sync_2ff, so no timing relation to clk exists to check at the first
# stage; their input delay above is unused.
set_false_path -from [get_ports {rst_n ch_a[*] ch_b[*] reset_btn[*]}]

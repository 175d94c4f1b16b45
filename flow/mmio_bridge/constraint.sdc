# Timing constraints of mmio_bridge: one clock, 36.864 MHz (27.127 ns).
current_design mmio_bridge

set clk_period 27.127
set io_fraction 0.25
# The register port's same-clock read is one period in all: the bridge's side
# is 0.25 P out to the targets and 0.25 P back from their read data, the
# targets' 0.5 P from addr and read to rdata (each target's constraints).
set target_fraction 0.75

create_clock -name clk -period $clk_period [get_ports clk]

# Every port gets a quarter of the period outside the block (the sequencer's
# MMIO and field-port pins) ...
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]
# ... but the register-port side, whose targets and read mux use the rest of
# the period (the register port's timing budget in the specification); these
# replace the delays above on those ports.
set_output_delay [expr {$clk_period * $target_fraction}] -clock clk \
  [get_ports {tgt_addr[*] tgt_wdata[*] tgt_write[*] tgt_read[*]}]
set_input_delay [expr {$clk_period * $target_fraction}] -clock clk [get_ports {tgt_rdata[*]}]

# rst_n is asynchronous: it enters only through reset_sync, so no timing
# relation to clk exists to check at its first stage; its input delay is unused.
set_false_path -from [get_ports rst_n]

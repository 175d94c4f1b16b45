# Timing constraints of overseer_safe_out: one clock, 36.864 MHz (27.127 ns).
current_design overseer_safe_out

set clk_period 27.127
set io_fraction 0.25
# The specification's budget for the asynchronous safe path inside the block,
# from safe_req_n to out_drive (safe-state driver chapter, "Constraints for a
# layout").
set safe_path_budget 10.0

create_clock -name clk -period $clk_period [get_ports clk]

# Every synchronous port gets a quarter of the period outside the block: the
# register port, out_drive (its paths from out_q and from the reset flop are
# clocked) and safe_state.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk \
  [get_ports {reg_addr[*] reg_wdata[*] reg_write reg_read}]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]

# rst_n, readback, wdt_trip, lockstep_error and the external fault inputs are
# asynchronous: each enters a register only at a reset_sync or sync_2ff first
# stage, so no timing relation to clk exists to check there. The input delay
# is given only so that every port has one; the false path makes it unused.
# (fault_in* by name pattern: a bus pattern of a port the netlist lacks is an error.)
set async_inputs [get_ports -quiet {rst_n readback* wdt_trip lockstep_error fault_in*}]
set_input_delay 0.0 -clock clk $async_inputs
set_false_path -from $async_inputs

# safe_req_n: an asynchronous pin with two kinds of path.
# (1) To out_drive, through one gate per output: a deliberate combinational
#     path with no launching or capturing clock, whose figure of merit is its
#     delay (safe-state driver chapter, "Asynchronous safe path"). It is timed
#     on a virtual clock of its own, safe_req, launched at the pin with no
#     input delay and captured at out_drive with no output delay, so that the
#     maximum delay below is the path's own delay; its crossings with clk (to
#     out_drive's clk output delay, and from out_q to a safe_req capture) are
#     not real paths and are cut. A max_delay on this path against clk's
#     output delay would be tightened by that delay (10 ns less 6.8 ns).
# (2) To registers: the sync_2ff first stage and the asynchronous set of the
#     pulse-capture flop ahead of it (async_pulse_catch). Neither has a timing
#     relation to clk: the capture flop is set at any time by design, and its
#     output is synchronized before use.
create_clock -name safe_req -period $clk_period
set_input_delay 0.0 -clock safe_req [get_ports safe_req_n]
set_output_delay 0.0 -clock safe_req -add_delay [get_ports {out_drive[*]}]
set_false_path -from [get_clocks safe_req] -to [get_clocks clk]
set_false_path -from [get_clocks clk] -to [get_clocks safe_req]
set_max_delay $safe_path_budget -from [get_ports safe_req_n] -to [get_ports {out_drive[*]}]
set_false_path -from [get_ports safe_req_n] -to [all_registers -data_pins]
set_false_path -from [get_ports safe_req_n] -to [all_registers -async_pins]

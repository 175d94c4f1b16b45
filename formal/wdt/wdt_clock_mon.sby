# The clock monitor's trip rule: CAUSE.CLOCK and the clk trip are set exactly
# at the end of a window of MW' clocks whose count of synchronized toggle
# changes lies outside [MIN, MAX]; the cause, the trip and the monitor's
# switch are sticky, and the settings hold while locked. On wdt_regs with
# wdt_clock_mon, k-induction with every input free after reset (the
# synchronized toggle included, so any wdt_clk behaviour); the cover task
# reaches a trip on a low and on a high count, and a window in the band.
# Run from this directory: sby -f wdt_clock_mon.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top wdt_mon_top reg_port_pkg.sv reg_port_if.sv wdt_pkg.sv wdt_regs_if.sv wdt_mon_if.sv wdt_regs.sv wdt_clock_mon.sv wdt_clock_mon_ref.sv wdt_clock_mon_props.sv wdt_mon_regs_props.sv wdt_mon_props_bind.sv wdt_mon_top.sv
prep -top wdt_mon_top

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/wdt/wdt_pkg.sv
../../rtl/wdt/wdt_regs_if.sv
../../rtl/wdt/wdt_mon_if.sv
../../rtl/wdt/wdt_regs.sv
../../rtl/wdt/wdt_clock_mon.sv
../../rtl/wdt/check/wdt_clock_mon_ref.sv
wdt_clock_mon_props.sv
wdt_mon_regs_props.sv
wdt_mon_props_bind.sv
wdt_mon_top.sv

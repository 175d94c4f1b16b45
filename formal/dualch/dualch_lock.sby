# LOCK and the interrupt on overseer_dualch (PAIRS = 2): LOCK never falls and
# freezes PRESCALE and every pair's configuration; PENDING keeps every change
# until an acknowledge; pair_irq is PENDING and MASK, low in the clock after
# an acknowledge: k-induction with every input free after an initial reset.
# Run from this directory: sby -f dualch_lock.sby
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top overseer_dualch reg_port_pkg.sv reg_port_if.sv sync_2ff.sv reset_sync.sv dualch_pkg.sv dualch_timebase_if.sv dualch_pair_if.sv dualch_timebase.sv dualch_debounce.sv dualch_pair.sv dualch_regs.sv overseer_dualch.sv dualch_regs_props.sv dualch_regs_bind.sv
prep -top overseer_dualch

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/lib/sync_2ff.sv
../../rtl/lib/reset_sync.sv
../../rtl/dualch/dualch_pkg.sv
../../rtl/dualch/dualch_timebase_if.sv
../../rtl/dualch/dualch_pair_if.sv
../../rtl/dualch/dualch_timebase.sv
../../rtl/dualch/dualch_debounce.sv
../../rtl/dualch/dualch_pair.sv
../../rtl/dualch/dualch_regs.sv
../../rtl/dualch/overseer_dualch.sv
dualch_regs_props.sv
dualch_regs_bind.sv

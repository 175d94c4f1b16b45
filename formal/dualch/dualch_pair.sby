# The pair safety rules on overseer_dualch (PAIRS = 2): release only in
# RELEASED and only after a clock with the pair enabled and OK; FAULT entered
# only by a fault condition and left only by a successful clear: k-induction
# with every input free after an initial reset. Run from this directory:
# sby -f dualch_pair.sby
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top overseer_dualch reg_port_pkg.sv reg_port_if.sv sync_2ff.sv reset_sync.sv dualch_pkg.sv dualch_timebase_if.sv dualch_pair_if.sv dualch_timebase.sv dualch_debounce.sv dualch_pair.sv dualch_regs.sv overseer_dualch.sv dualch_pair_props.sv dualch_pair_bind.sv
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
dualch_pair_props.sv
dualch_pair_bind.sv

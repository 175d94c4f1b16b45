# No trip without a cause, and the cause matches the event, on wdt_core:
# k-induction with every input free after reset. Run from this directory:
# sby -f wdt_core.sby
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top wdt_core_top wdt_pkg.sv wdt_core_if.sv wdt_core.sv wdt_cause_ref.sv wdt_core_props.sv wdt_core_props_bind.sv wdt_core_top.sv
prep -top wdt_core_top

[files]
../../rtl/wdt/wdt_pkg.sv
../../rtl/wdt/wdt_core_if.sv
../../rtl/wdt/wdt_core.sv
../../rtl/wdt/check/wdt_cause_ref.sv
wdt_core_props.sv
wdt_core_props_bind.sv
wdt_core_top.sv

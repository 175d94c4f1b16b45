# No interrupt without a capture, captures and overrun only from events, and
# the debounce rule, on overseer_icap without its synchronizers: k-induction
# with every input free after reset. Run from this directory:
# sby -f icap_core.sby
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top icap_core_top reg_port_pkg.sv reg_port_if.sv icap_pkg.sv icap_timebase_if.sv icap_chan_if.sv icap_timebase.sv icap_debounce.sv icap_regs.sv icap_regs_props.sv icap_debounce_props.sv icap_props_bind.sv icap_core_top.sv
prep -top icap_core_top

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/icap/icap_pkg.sv
../../rtl/icap/icap_timebase_if.sv
../../rtl/icap/icap_chan_if.sv
../../rtl/icap/icap_timebase.sv
../../rtl/icap/icap_debounce.sv
../../rtl/icap/icap_regs.sv
icap_regs_props.sv
icap_debounce_props.sv
icap_props_bind.sv
icap_core_top.sv

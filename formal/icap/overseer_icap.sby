# No interrupt without a capture, captures and overrun only from events, the
# debounce rule and the event FIFO's invariants, on overseer_icap: k-induction
# with every input free after an initial reset. Run from this directory:
# sby -f overseer_icap.sby
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top overseer_icap reg_port_pkg.sv reg_port_if.sv sync_2ff.sv reset_sync.sv ram_1rnw_flop.sv icap_pkg.sv icap_timebase_if.sv icap_chan_if.sv icap_fifo_if.sv icap_timebase.sv icap_debounce.sv icap_fifo.sv icap_regs.sv overseer_icap.sv icap_regs_props.sv icap_debounce_props.sv icap_fifo_props.sv icap_props_bind.sv
prep -top overseer_icap

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/lib/sync_2ff.sv
../../rtl/lib/reset_sync.sv
../../rtl/lib/ram_1rnw_flop.sv
../../rtl/icap/icap_pkg.sv
../../rtl/icap/icap_timebase_if.sv
../../rtl/icap/icap_chan_if.sv
../../rtl/icap/icap_fifo_if.sv
../../rtl/icap/icap_timebase.sv
../../rtl/icap/icap_debounce.sv
../../rtl/icap/icap_fifo.sv
../../rtl/icap/icap_regs.sv
../../rtl/icap/overseer_icap.sv
icap_regs_props.sv
icap_debounce_props.sv
icap_fifo_props.sv
icap_props_bind.sv

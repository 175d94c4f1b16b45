# overseer_icap sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/sync_2ff.sv
rtl/lib/reset_sync.sv
rtl/lib/ram_1rnw_flop.sv
rtl/icap/icap_pkg.sv
rtl/icap/icap_timebase_if.sv
rtl/icap/icap_chan_if.sv
rtl/icap/icap_fifo_if.sv
rtl/icap/icap_timebase.sv
rtl/icap/icap_debounce.sv
rtl/icap/icap_fifo.sv
rtl/icap/icap_regs.sv
rtl/icap/overseer_icap.sv

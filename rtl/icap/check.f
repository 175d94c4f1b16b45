# overseer_icap checkers and their bind file
-f rtl/regport/check.f
-f rtl/lib/reset_sync_check.f
rtl/icap/check/icap_timebase_checker.sv
rtl/icap/check/icap_debounce_checker.sv
rtl/icap/check/icap_regs_checker.sv
rtl/icap/check/icap_fifo_checker.sv
rtl/lib/check/ram_1rnw_flop_checker.sv
rtl/icap/check/overseer_icap_checker.sv
rtl/icap/check/icap_binds.sv

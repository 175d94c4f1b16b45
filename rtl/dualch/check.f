# overseer_dualch checkers and their bind file
-f rtl/regport/check.f
-f rtl/lib/reset_sync_check.f
rtl/dualch/check/dualch_timebase_checker.sv
rtl/dualch/check/dualch_debounce_checker.sv
rtl/dualch/check/dualch_pair_checker.sv
rtl/dualch/check/dualch_regs_checker.sv
rtl/dualch/check/overseer_dualch_checker.sv
rtl/dualch/check/dualch_binds.sv

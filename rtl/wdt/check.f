# overseer_wdt checkers and their bind files
-f rtl/regport/check.f
-f rtl/lib/check.f
rtl/wdt/check/wdt_cause_ref.sv
rtl/wdt/check/wdt_clock_mon_ref.sv
rtl/wdt/check/wdt_clock_mon_checker.sv
rtl/wdt/check/wdt_core_checker.sv
rtl/wdt/check/wdt_regs_checker.sv
rtl/wdt/check/overseer_wdt_checker.sv
rtl/wdt/check/wdt_binds.sv
rtl/wdt/check/wdt_reset_sync_binds.sv

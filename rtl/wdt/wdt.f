# overseer_wdt sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/sync_2ff.sv
rtl/lib/reset_sync.sv
rtl/lib/cdc_handshake.sv
rtl/wdt/wdt_pkg.sv
rtl/wdt/wdt_regs_if.sv
rtl/wdt/wdt_core_if.sv
rtl/wdt/wdt_mon_if.sv
rtl/wdt/wdt_regs.sv
rtl/wdt/wdt_core.sv
rtl/wdt/wdt_clock_mon.sv
rtl/wdt/overseer_wdt.sv

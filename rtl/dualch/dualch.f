# overseer_dualch sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/sync_2ff.sv
rtl/lib/reset_sync.sv
rtl/dualch/dualch_pkg.sv
rtl/dualch/dualch_timebase_if.sv
rtl/dualch/dualch_pair_if.sv
rtl/dualch/dualch_timebase.sv
rtl/dualch/dualch_debounce.sv
rtl/dualch/dualch_pair.sv
rtl/dualch/dualch_regs.sv
rtl/dualch/overseer_dualch.sv

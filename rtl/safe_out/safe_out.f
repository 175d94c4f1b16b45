# overseer_safe_out sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/sync_2ff.sv
rtl/lib/reset_sync.sv
rtl/lib/async_pulse_catch.sv
rtl/safe_out/safe_out_pkg.sv
rtl/safe_out/safe_out_if.sv
rtl/safe_out/safe_out_regs.sv
rtl/safe_out/safe_out_ctrl.sv
rtl/safe_out/safe_out_gate.sv
rtl/safe_out/overseer_safe_out.sv

# overseer_safe_out checkers and their bind file
-f rtl/regport/check.f
-f rtl/lib/reset_sync_check.f
-f rtl/lib/async_pulse_catch_check.f
rtl/safe_out/check/safe_out_cause_ref.sv
rtl/safe_out/check/safe_out_ctrl_checker.sv
rtl/safe_out/check/safe_out_regs_checker.sv
rtl/safe_out/check/overseer_safe_out_checker.sv
rtl/safe_out/check/safe_out_binds.sv

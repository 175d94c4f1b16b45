# lockstep_cmp checkers and their bind files
-f rtl/regport/check.f
rtl/lib/check/edge_only_checker.sv
rtl/lockstep/check/lockstep_cmp_checker.sv
rtl/lockstep/check/lockstep_binds.sv

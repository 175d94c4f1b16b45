# lockstep_cmp checkers and their bind files without the shared library's checkers
-f rtl/regport/check.f
rtl/lockstep/check/lockstep_cmp_checker.sv
rtl/lockstep/check/lockstep_binds.sv

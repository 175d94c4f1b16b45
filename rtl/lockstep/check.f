# lockstep_cmp checkers and their bind files
-f rtl/lib/reset_sync_check.f
-f rtl/lockstep/check_units.f

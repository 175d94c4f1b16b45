# lockstep_cmp sources, repository-relative; one file a line
-f rtl/regport/regport.f
rtl/lib/reset_sync.sv
-f rtl/lockstep/lockstep_units.f

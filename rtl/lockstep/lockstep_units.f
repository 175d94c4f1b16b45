# lockstep_cmp units without the shared library, repository-relative; one file a line
rtl/lockstep/lockstep_pkg.sv
rtl/lockstep/lockstep_inject_if.sv
rtl/lockstep/lockstep_status_if.sv
rtl/lockstep/lockstep_delay.sv
rtl/lockstep/lockstep_compare.sv
rtl/lockstep/lockstep_selftest.sv
rtl/lockstep/lockstep_regs.sv
rtl/lockstep/lockstep_cmp.sv

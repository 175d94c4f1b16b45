# overseer_seq_lockstep checkers: the sequencer's (bound to both copies, the shared
# library's with them), the comparator's, and the pair's input-delay checker
-f rtl/overseer_seq_check.f
-f rtl/lockstep/check_units.f
rtl/lockstep/check/overseer_seq_lockstep_checker.sv
rtl/lockstep/check/seq_lockstep_binds.sv

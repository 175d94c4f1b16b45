# overseer_seq_lockstep sources: the sequencer, the register port and the
# comparator units (the shared library comes with the sequencer's list)
-f rtl/overseer_seq.f
-f rtl/regport/regport.f
-f rtl/lockstep/lockstep_units.f
rtl/lockstep/seq_lockstep_pkg.sv
rtl/lockstep/overseer_seq_lockstep.sv

# lockstep_cmp with the groups of overseer_seq_lockstep (27, 1, 80, 21 and 6
# bits, GROUP_WIDTHS 64'h000000061550011b) and DELAY 2. Task equal: with the
# shadow side equal to the master side delayed by DELAY (free while a plain
# reset_sync of the shadow's pin is 1, a reset of the shadow alone included),
# neither error output ever rises, COMPARING follows the enable rule, and the
# self-test injects one bit inside the expected group. Task differences: with a
# free shadow side and no self-test, ERROR and SYNDROME follow the
# specification's error latch. k-induction. Run from this directory:
# sby -f lockstep_cmp_seq.sby
[tasks]
equal
differences

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
equal: read_slang --top lockstep_cmp_formal -GGROUPS=5 -GGROUP_WIDTHS=64'h000000061550011b -GDELAY=2 -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
differences: read_slang --top lockstep_cmp_formal -GGROUPS=5 -GGROUP_WIDTHS=64'h000000061550011b -GDELAY=2 -GDIFFERENCES=1 -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
prep -top lockstep_cmp_formal

[files]
rtl ../../rtl
lockstep_selftest_props.sv
lockstep_selftest_props_bind.sv
lockstep_cmp_formal.sv

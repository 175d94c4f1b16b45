# lockstep_cmp with the groups of overseer_seq_lockstep (27, 1, 80, 21 and 6
# bits, GROUP_WIDTHS 64'h000000061550011b) and DELAY 2: with the shadow side
# equal to the master side delayed by DELAY (free while the shadow is in
# reset, a reset of the shadow alone included), neither error output ever rises,
# COMPARING follows the enable rule, and the self-test injects one bit inside
# the expected group. k-induction. Run from this directory:
# sby -f lockstep_cmp_seq.sby
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top lockstep_cmp_formal -GGROUPS=5 -GGROUP_WIDTHS=64'h000000061550011b -GDELAY=2 -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
prep -top lockstep_cmp_formal

[files]
rtl ../../rtl
lockstep_selftest_props.sv
lockstep_selftest_props_bind.sv
lockstep_cmp_formal.sv

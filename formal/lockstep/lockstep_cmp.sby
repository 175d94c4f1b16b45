# lockstep_cmp with three groups (3, 1 and 4 bits) and DELAY 5: with the
# shadow side equal to the master side delayed by DELAY (free while the shadow
# is in reset, a reset of the shadow alone included), neither error output
# ever rises, COMPARING follows the enable rule, and the self-test injects one
# bit inside the expected group. k-induction. Run from this directory:
# sby -f lockstep_cmp.sby
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang --top lockstep_cmp_formal -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
prep -top lockstep_cmp_formal

[files]
rtl ../../rtl
lockstep_selftest_props.sv
lockstep_selftest_props_bind.sv
lockstep_cmp_formal.sv

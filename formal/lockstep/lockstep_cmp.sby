# lockstep_cmp with three groups (3, 1 and 4 bits) and DELAY 5. Task equal:
# with the shadow side equal to the master side delayed by DELAY (free while
# a plain reset_sync of the shadow's pin is 1, a reset of the shadow alone
# included), neither error output ever rises, COMPARING follows the enable
# rule, and the self-test injects one bit inside the expected group. Task
# differences: with a free shadow side and no self-test, ERROR and SYNDROME
# follow the specification's error latch (lockstep_error from clock c + 1 after
# a shadow difference in clock c, c + DELAY + 1 after a master difference).
# k-induction. Run from this directory: sby -f lockstep_cmp.sby
[tasks]
equal
differences

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
equal: read_slang --top lockstep_cmp_formal -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
differences: read_slang --top lockstep_cmp_formal -GDIFFERENCES=1 -f rtl/lockstep/lockstep.f lockstep_selftest_props.sv lockstep_selftest_props_bind.sv lockstep_cmp_formal.sv
prep -top lockstep_cmp_formal

[files]
rtl ../../rtl
lockstep_selftest_props.sv
lockstep_selftest_props_bind.sv
lockstep_cmp_formal.sv

# seq_core with free inputs (core_formal, debug properties): an instruction
# at an enabled breakpoint never executes after a start unless it is the
# start's first; a RAM word written without the inversion arm reads back as
# written with good parity (k-induction, 1 and 2 banks of data RAM).
[tasks]
banks1
banks2

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
banks1: read_slang --top core_formal -G RAM_BANKS=1 -G PROVE_DEBUG=1 -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/core/core_formal.sv
banks2: read_slang --top core_formal -G RAM_BANKS=2 -G PROVE_DEBUG=1 -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/core/core_formal.sv
prep -top core_formal

[files]
rtl ../../rtl
formal/core/core_formal.sv ../core/core_formal.sv
formal/common/formal_reset.sv ../common/formal_reset.sv

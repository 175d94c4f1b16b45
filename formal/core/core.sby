# seq_core with free inputs: phase ring, halted core, halt latency, SP range,
# at the smallest and the largest data RAM (PDR).
[tasks]
banks1
banks16

[options]
mode prove

[engines]
abc pdr

[script]
banks1: read_slang --top core_formal -G RAM_BANKS=1 -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/core/core_formal.sv
banks16: read_slang --top core_formal -G RAM_BANKS=16 -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/core/core_formal.sv
prep -top core_formal

[files]
rtl ../../rtl
formal/core/core_formal.sv core_formal.sv
formal/common/formal_reset.sv ../common/formal_reset.sv

# seq_core with free inputs: phase ring, halted core, halt latency, SP range.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top core_formal -f rtl/overseer_seq.f formal/core/core_formal.sv
prep -top core_formal

[files]
rtl ../../rtl
formal/core/core_formal.sv core_formal.sv

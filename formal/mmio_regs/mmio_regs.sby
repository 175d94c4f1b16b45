# mmio_regs with free write ports: CPU write wins, lost flags exact.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top mmio_regs_formal -f rtl/overseer_seq.f formal/mmio_regs/mmio_regs_formal.sv
prep -top mmio_regs_formal

[files]
rtl ../../rtl
formal/mmio_regs/mmio_regs_formal.sv mmio_regs_formal.sv

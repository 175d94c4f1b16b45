# mmio_regs with free write ports: CPU write wins, lost flags exact.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top mmio_regs_formal -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/mmio_regs/mmio_regs_formal.sv
prep -top mmio_regs_formal

[files]
rtl ../../rtl
formal/mmio_regs/mmio_regs_formal.sv mmio_regs_formal.sv
formal/common/formal_reset.sv ../common/formal_reset.sv

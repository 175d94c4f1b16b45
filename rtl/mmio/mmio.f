# mmio unit sources, repository-relative; one file a line
rtl/mmio/mmio_regs.sv

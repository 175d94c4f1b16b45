# mmio checkers and their bind files
rtl/mmio/check/mmio_regs_checker.sv
rtl/mmio/check/mmio_binds.sv

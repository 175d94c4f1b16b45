`verilator_config
// Simulation only: the lockstep benches plant faults by forcing these nets (a
// group's mismatch signal, a copy's UART line and MMIO registers).
forceable -module "lockstep_compare" -var "mismatch"
forceable -module "uart_tx" -var "line_q"
forceable -module "mmio_regs" -var "register_q"

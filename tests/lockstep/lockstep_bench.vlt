`verilator_config
// Simulation only: the lockstep benches plant faults by forcing these nets (a
// group's mismatch signal, a copy's UART line and MMIO registers) and by
// depositing an inverted bit into one flop of each compare group of a copy.
public_flat_rw -module "lockstep_compare" -var "mismatch"
public_flat_rw -module "uart_tx" -var "line_q"
public_flat_rw -module "mmio_regs" -var "register_q"
public_flat_rw -module "mmio_regs" -var "write_event_q"
public_flat_rw -module "pc_stack" -var "pc_q"
public_flat_rw -module "run_ctrl" -var "fault_code_q"
forceable -module "lockstep_compare" -var "mismatch"
forceable -module "uart_tx" -var "line_q"
forceable -module "mmio_regs" -var "register_q"

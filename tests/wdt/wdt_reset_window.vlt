`verilator_config
// Simulation only: the reset-window bench deposits into these flops the value that they
// take when a reset pin falls in the hold window of their clock's edge.
public_flat_rw -module "wdt_regs" -var "snapshot_q"
public_flat_rw -module "reset_sync" -var "rst_q"

`verilator_config
// Simulation only, the reset-window bench: the flops it deposits into, each the value it
// would hold had it taken a reset at the edge before (tests/tb/sim.vlt makes the rest
// readable only). The PROG_WRITE group with the halted flag that gates its strobe, and the
// output flop of reset_sync.
public_flat_rw -module "cmd_exec" -var "prog_addr_q"
public_flat_rw -module "cmd_exec" -var "prog_wdata_q"
public_flat_rw -module "cmd_exec" -var "prog_write_strobe_q"
public_flat_rw -module "run_ctrl" -var "halted_q"
public_flat_rw -module "reset_sync" -var "rst_q"

`verilator_config
// Simulation only. Every variable is readable from cocotb; only the bench's top (its
// harness or a block's flat top, made writable by tests/run.py), the harness modules
// (named tb_, also when one harness holds another) and the variables below are
// writable, so the model does not re-evaluate all combinational logic at every clock.
public_flat_rd -module "*" -var "*"
public_flat_rw -module "tb_*" -var "*"
// The benches preload the data RAM (it is not reset) by a deposit into its storage.
public_flat_rw -module "ram_1r1w_flop" -var "storage"
// The core benches raise run-control requests on dbg_if in an exact phase, in place of
// cmd_exec, by forcing these nets.
public_flat_rw -module "dbg_if" -var "halt_req"
public_flat_rw -module "dbg_if" -var "run_req"
public_flat_rw -module "dbg_if" -var "step_req"
public_flat_rw -module "dbg_if" -var "reset_req"
forceable -module "dbg_if" -var "halt_req"
forceable -module "dbg_if" -var "run_req"
forceable -module "dbg_if" -var "step_req"
forceable -module "dbg_if" -var "reset_req"
// And a host debug-register write (reg_write with its index and data), in an exact clock.
public_flat_rw -module "dbg_if" -var "reg_write"
public_flat_rw -module "dbg_if" -var "reg_index"
public_flat_rw -module "dbg_if" -var "reg_wdata"
forceable -module "dbg_if" -var "reg_write"
forceable -module "dbg_if" -var "reg_index"
forceable -module "dbg_if" -var "reg_wdata"

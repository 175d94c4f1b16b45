`verilator_config
// Simulation only: the core benches raise run-control requests on dbg_if in an
// exact phase, in place of cmd_exec, by forcing these nets.
forceable -module "dbg_if" -var "halt_req"
forceable -module "dbg_if" -var "run_req"
forceable -module "dbg_if" -var "step_req"
forceable -module "dbg_if" -var "reset_req"

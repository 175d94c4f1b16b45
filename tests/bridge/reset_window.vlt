`verilator_config
// Simulation only: the reset-window bench deposits an asserting reset's value,
// right after a fall of the bridge's reset pin, into these flops: each register
// of bridge_seq, and the output flop of reset_sync.
public_flat_rw -module "bridge_seq" -var "state_q"
public_flat_rw -module "bridge_seq" -var "cmd_q"
public_flat_rw -module "bridge_seq" -var "addr_q"
public_flat_rw -module "bridge_seq" -var "wdata_q"
public_flat_rw -module "bridge_seq" -var "rdata_q"
public_flat_rw -module "bridge_seq" -var "overrun_q"
public_flat_rw -module "bridge_seq" -var "lost_q"
public_flat_rw -module "bridge_seq" -var "retry_q"
public_flat_rw -module "bridge_seq" -var "status_lost_q"
public_flat_rw -module "reset_sync" -var "rst_q"

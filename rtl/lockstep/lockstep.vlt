`verilator_config
// Lint waivers of overseer_seq_lockstep for verilator -Wall, each with its reason.
// The group indices name the syndrome bits for software and benches; the RTL
// lays the groups out through the output structure, not by index.
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/seq_lockstep_pkg.sv" -match "*'Group*"
// The shadow's reset is the pair's reset through a sync_2ff: that synchronizer
// exists because the pair's reset is asserted asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/reset_sync.sv" -match "*overseer_seq_lockstep.u_reset_sync.release_sync*"
// The last stage of the shadow's reset delay drives the shadow's reset_sync,
// as the pair's reset drives the master's; the stages before it are a plain
// pipeline of a signal that is already synchronous.
lint_off -rule SYNCASYNCNET -file "*rtl/lockstep/lockstep_delay.sv" -match "*u_shadow_rst_delay.stage_q*"
// At DELAY = 2 the shadow's reset input is the output of its sync_2ff; the
// pair's checker samples it to compare it with the master's reset input.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/sync_2ff.sv" -match "*u_shadow_rst_sync.sync_stage*"

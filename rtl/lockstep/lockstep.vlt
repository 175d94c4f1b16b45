`verilator_config
// Lint waivers of overseer_seq_lockstep for verilator -Wall, each with its reason.
// The group indices name the syndrome bits for software and benches; the RTL
// lays the groups out through the output structure, not by index.
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/seq_lockstep_pkg.sv" -match "*'Group*"
// The pair's conditioned reset is both the reset input of the copies (each
// conditions it again with its own reset_sync) and the synchronous reset of
// the pair's own flops, as a reset_sync output is everywhere else.
lint_off -rule SYNCASYNCNET -file "*rtl/lockstep/overseer_seq_lockstep.sv" -match "*overseer_seq_lockstep.pair_rst_n*"
// The pair's checker samples the shadow's reset input to check its release
// against the master's.
lint_off -rule SYNCASYNCNET -file "*rtl/lockstep/overseer_seq_lockstep.sv" -match "*overseer_seq_lockstep.shadow_rst_n*"

`verilator_config
// Lint waivers for verilator -Wall, each with its reason.
// The package holds the whole constant set shared by the units; no single
// unit uses every constant.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/overseer_pkg.sv"
// The obs_* signals of seq_core are observation points for the testbenches (see the
// verification plan); nothing in the design reads them and synthesis removes them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/seq_core.sv" -match "*'obs_*"

`verilator_config
// Lint waivers for verilator -Wall, each with its reason.
// The package holds the whole constant set shared by the units; no single
// unit uses every constant.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/overseer_pkg.sv"

`verilator_config
// Lint waivers for the shipped design, each with its reason

// The packages hold constants for every build and for the testbenches, and
// no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The synchronizer's last stage is the asynchronous reset of the whole design
// and is itself clocked, by construction.
lint_off -rule SYNCASYNCNET -file "*/fmg_sync_reset.sv"

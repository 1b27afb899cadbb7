`verilator_config

// The assertion macros read rst_ni in disable iff, which Verilator counts as a
// synchronous use beside the asynchronous reset of the flops.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The packages hold the sizes of every configuration and build option, and
// each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

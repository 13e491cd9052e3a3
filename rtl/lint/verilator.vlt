// ============================================================================
// lint/verilator.vlt : lint waivers
// ============================================================================

`verilator_config

// Package defaults and helpers that a given build does not use
lint_off -rule UNUSEDPARAM -file "*/sw_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/sw_pkg.sv"

// The assertion macros sample the asynchronous reset in disable iff, which
// the linter reports as a reset used both ways
lint_off -rule SYNCASYNCNET

// ============================================================================
// verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Package defaults and helpers that a given build does not use
lint_off -rule UNUSEDPARAM -file "*/sw_pkg.sv"

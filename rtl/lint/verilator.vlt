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

// ----------------------------------------------------------------------------
// AXI5 network interface
// ----------------------------------------------------------------------------
// Package sizes, defaults and helpers that one unit alone does not use
lint_off -rule UNUSEDPARAM -file "*/sw_axi_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/sw_axi_pkg.sv"
// Tile ports of the mesh testbench that only the cocotb test reads
lint_off -rule UNUSEDSIGNAL -file "*/sw_axi_mesh_tb.sv"

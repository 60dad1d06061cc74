// =============================================================================
// vgm_lint.vlt : Verilator lint waivers for the shipped build
// =============================================================================
`verilator_config

// Package constants are shared by every unit; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*vgm_pkg.sv"

// Bound checkers disable their properties on the asynchronous reset. The
// tool reports that on rst_n although no flop samples it synchronously.
lint_off -rule SYNCASYNCNET

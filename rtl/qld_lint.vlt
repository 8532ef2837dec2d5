// =============================================================================
// qld_lint.vlt : Verilator lint waivers for the whole design
// =============================================================================

`verilator_config

// The assertion macros disable on !rst_ni, which Verilator counts as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The descriptor and record field named queue is also a reserved name of the generated
// model, which Verilator renames
lint_off -rule SYMRSVDWORD -file "*/qld_pkg.sv"

// Package limits serve some builds and units only
lint_off -rule UNUSEDPARAM -file "*/qld_pkg.sv"

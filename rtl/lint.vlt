// ============================================================================
// lint.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package sizes that only some builds or later units use
lint_off -rule UNUSEDPARAM -file "*/flu_pkg.sv"

// ============================================================================
// lint.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package sizes that only some builds or later units use
lint_off -rule UNUSEDPARAM -file "*/flu_pkg.sv"

// Assertions read the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET -file "*/flu_*.sv"

// Outputs that feed units not yet in the top (uop cache refetch state and
// carry-out) are left open on purpose
lint_off -rule PINCONNECTEMPTY -file "*/flu_top.sv"

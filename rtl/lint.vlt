// ============================================================================
// lint.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package sizes that only some builds or later units use
lint_off -rule UNUSEDPARAM -file "*/flu_pkg.sv"

// Assertions read the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET -file "*/flu_ftq*.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_bpu*.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_icache*.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_itlb.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_prefetch.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_predecode.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_aligner.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_decode.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_seq*.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_uop_queue.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_csr.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_fusion.sv"
lint_off -rule SYNCASYNCNET -file "*/flu_sp_tracker.sv"

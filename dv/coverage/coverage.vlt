// ============================================================================
// coverage.vlt
// Coverage switched off for testbench code
// ============================================================================

`verilator_config

// The summary counts the RTL only, and the testbench points would add
// counter updates to every inlined testbench function. Cover properties of
// dv/cover/ stay counted.
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/macros/*"

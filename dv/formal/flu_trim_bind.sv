// ============================================================================
// flu_trim_bind.sv
// Attaches the trim stage property to every trim stage
// ============================================================================

bind flu_uc_trim flu_trim_props u_trim_props (.*);

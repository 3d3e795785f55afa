// ============================================================================
// flu_formal_reset_bind_trim.sv
// Attaches the proof reset to the trim stage
// ============================================================================

bind flu_uc_trim flu_formal_reset u_formal_reset (.*);

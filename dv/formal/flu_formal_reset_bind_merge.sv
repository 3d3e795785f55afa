// ============================================================================
// flu_formal_reset_bind_merge.sv
// Attaches the proof reset to the merge
// ============================================================================

bind flu_uc_merge flu_formal_reset u_formal_reset (.*);

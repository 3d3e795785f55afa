// ============================================================================
// flu_formal_reset_bind_bpu.sv
// Attaches the proof reset to the predictor
// ============================================================================

bind flu_bpu flu_formal_reset u_formal_reset (.*);

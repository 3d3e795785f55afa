// ============================================================================
// flu_formal_reset_bind_decode.sv
// Attaches the proof reset to the decode stage
// ============================================================================

bind flu_decode flu_formal_reset u_formal_reset (.*);

// ============================================================================
// flu_formal_reset_bind_decoder.sv
// Attaches the proof reset to the decoder
// ============================================================================

bind flu_decoder flu_formal_reset u_formal_reset (.*);

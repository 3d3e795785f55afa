// ============================================================================
// flu_formal_reset_bind_icache.sv
// Attaches the proof reset to the I-cache
// ============================================================================

bind flu_icache flu_formal_reset u_formal_reset (.*);

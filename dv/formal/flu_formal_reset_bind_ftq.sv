// ============================================================================
// flu_formal_reset_bind_ftq.sv
// Attaches the proof reset to the FTQ
// ============================================================================

bind flu_ftq flu_formal_reset u_formal_reset (.*);

// ============================================================================
// flu_formal_reset_bind_fusion.sv
// Attaches the proof reset to the fusion unit
// ============================================================================

bind flu_fusion flu_formal_reset u_formal_reset (.*);

// ============================================================================
// flu_formal_reset_bind_tracker.sv
// Attaches the proof reset to the stack tracker
// ============================================================================

bind flu_sp_tracker flu_formal_reset u_formal_reset (.*);

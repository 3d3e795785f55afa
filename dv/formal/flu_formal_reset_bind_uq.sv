// ============================================================================
// flu_formal_reset_bind_uq.sv
// Attaches the proof reset to the loop-buffer control
// ============================================================================

bind flu_uop_queue_loop flu_formal_reset u_formal_reset (.*);

// ============================================================================
// flu_uq_lock_bind.sv
// Attaches the lock property to every loop-buffer control
// ============================================================================

bind flu_uop_queue_loop flu_uq_lock_props u_uq_lock_props (.*);

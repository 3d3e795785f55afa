// ============================================================================
// flu_tracker_bind.sv
// Attaches the order properties to every stack tracker
// ============================================================================

bind flu_sp_tracker flu_tracker_props u_tracker_props (.*);

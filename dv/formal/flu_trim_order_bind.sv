// ============================================================================
// flu_trim_order_bind.sv
// Attaches the trim order properties to every trim stage
// ============================================================================

bind flu_uc_trim flu_trim_order_props u_trim_order_props (.*);

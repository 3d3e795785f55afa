// ============================================================================
// flu_fusion_bind.sv
// Attaches the fusion properties to every fusion unit
// ============================================================================

bind flu_fusion flu_fusion_props u_fusion_props (.*);

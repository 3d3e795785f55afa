// ============================================================================
// flu_decode_bind.sv
// Attaches the decode order properties to every decode stage
// ============================================================================

bind flu_decode flu_decode_props u_decode_props (.*);

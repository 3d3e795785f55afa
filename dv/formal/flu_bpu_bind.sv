// ============================================================================
// flu_bpu_bind.sv
// Attaches the correction timing properties to the predictor
// ============================================================================

bind flu_bpu flu_bpu_props u_bpu_props (.*);

// ============================================================================
// flu_ftq_bind.sv
// Attaches the FTQ properties to every queue instance
// ============================================================================

bind flu_ftq flu_ftq_props u_ftq_props (.*);

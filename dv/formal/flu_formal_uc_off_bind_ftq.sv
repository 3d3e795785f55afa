// ============================================================================
// flu_formal_uc_off_bind_ftq.sv
// Attaches the uop-cache assumption to the FTQ
// ============================================================================

bind flu_ftq flu_formal_uc_off u_formal_uc_off (.*);

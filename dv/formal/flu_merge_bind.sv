// ============================================================================
// flu_merge_bind.sv
// Attaches the merge property to every merge
// ============================================================================

bind flu_uc_merge flu_merge_props u_merge_props (.*);

// ============================================================================
// flu_icache_bind.sv
// Attaches the I-cache properties to every I-cache instance
// ============================================================================

bind flu_icache flu_icache_props u_icache_props (.*);

// ============================================================================
// flu_icache_hit_bind.sv
// Attaches the hit latency properties to the I-cache proof
// ============================================================================

bind flu_icache flu_icache_hit_props u_icache_hit_props (.*);

// ============================================================================
// flu_icache_miss_bind.sv
// Attaches the miss latency properties to the I-cache proof
// ============================================================================

bind flu_icache flu_icache_miss_props u_icache_miss_props (.*);

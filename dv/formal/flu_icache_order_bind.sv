// ============================================================================
// flu_icache_order_bind.sv
// Attaches the window order properties to every I-cache
// ============================================================================

bind flu_icache flu_icache_order_props u_icache_order_props (.*);

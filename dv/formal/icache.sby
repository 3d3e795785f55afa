[tasks]
ready_prove prove ready_set
stale_bmc bounded stale_set stale_read
stale_prove prove stale_set stale_read
stale_cover cover stale_read
order_prove prove order_set
order_bmc bounded order_set
order_cover cover order_set
miss_bmc bounded miss_set
miss_cover cover miss_set
hit_bmc bounded hit_set
hit_cover cover hit_set

[options]
prove: mode prove
bounded: mode bmc
stale_bmc: depth 12
order_bmc: depth 10
cover: mode cover
stale_cover: depth 14
order_cover: depth 10
miss_bmc: depth 12
miss_cover: depth 14
hit_bmc: depth 14
hit_cover: depth 16
multiclock off

[engines]
prove: abc pdr
bounded: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
order_set: read_slang --blackboxed-module flu_itlb --blackboxed-module flu_icache_miss --blackboxed-module flu_prefetch --blackboxed-module flu_icache_store --blackboxed-module flu_icache_inval -DFLU_FORMAL -Irtl -Idv/formal --top flu_icache rtl/flu_pkg.sv rtl/flu_fetch_pkg.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_itlb.sv rtl/flu_icache_miss.sv rtl/flu_prefetch.sv rtl/flu_icache_store.sv rtl/flu_icache_replay.sv rtl/flu_icache_f2.sv rtl/flu_icache_inval.sv rtl/flu_icache_f3.sv rtl/flu_icache.sv dv/formal/flu_icache_order_props.sv dv/formal/flu_icache_order_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_icache.sv
ready_set: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_icache rtl/flu_pkg.sv rtl/flu_fetch_pkg.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_itlb.sv rtl/flu_icache_miss.sv rtl/flu_prefetch.sv rtl/flu_icache_store.sv rtl/flu_icache_replay.sv rtl/flu_icache_f2.sv rtl/flu_icache_inval.sv rtl/flu_icache_f3.sv rtl/flu_icache.sv dv/formal/flu_icache_props.sv dv/formal/flu_icache_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_icache.sv
miss_set: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_icache rtl/flu_pkg.sv rtl/flu_fetch_pkg.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_itlb.sv rtl/flu_icache_miss.sv rtl/flu_prefetch.sv rtl/flu_icache_store.sv rtl/flu_icache_replay.sv rtl/flu_icache_f2.sv rtl/flu_icache_inval.sv rtl/flu_icache_f3.sv rtl/flu_icache.sv dv/formal/flu_icache_miss_props.sv dv/formal/flu_icache_miss_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_icache.sv
hit_set: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_icache rtl/flu_pkg.sv rtl/flu_fetch_pkg.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_itlb.sv rtl/flu_icache_miss.sv rtl/flu_prefetch.sv rtl/flu_icache_store.sv rtl/flu_icache_replay.sv rtl/flu_icache_f2.sv rtl/flu_icache_inval.sv rtl/flu_icache_f3.sv rtl/flu_icache.sv dv/formal/flu_icache_hit_props.sv dv/formal/flu_icache_hit_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_icache.sv
stale_read: read_slang -DFLU_FORMAL -DFLU_FORMAL_STALE -Irtl -Idv/formal --top flu_icache rtl/flu_pkg.sv rtl/flu_fetch_pkg.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_itlb.sv rtl/flu_icache_miss.sv rtl/flu_prefetch.sv rtl/flu_icache_store.sv rtl/flu_icache_replay.sv rtl/flu_icache_f2.sv rtl/flu_icache_inval.sv rtl/flu_icache_f3.sv rtl/flu_icache.sv dv/formal/flu_icache_props.sv dv/formal/flu_icache_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_icache.sv
proc
order_set: cutpoint -blackbox
setundef -undriven -anyseq
prep -top flu_icache
memory_map
opt -fast
flatten
ready_set: chformal -assert -remove flu_icache/t:$check flu_icache/u_icache_props.ReadyAfterFlush_P %d
stale_set: chformal -assert -remove flu_icache/t:$check flu_icache/u_icache_props.NoStale* %d

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_fetch_pkg.sv rtl/flu_fetch_pkg.sv
rtl/flu_ram_sp.sv rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv rtl/flu_ram_flop.sv
rtl/flu_itlb.sv rtl/flu_itlb.sv
rtl/flu_icache_miss.sv rtl/flu_icache_miss.sv
rtl/flu_prefetch.sv rtl/flu_prefetch.sv
rtl/flu_icache_store.sv rtl/flu_icache_store.sv
rtl/flu_icache_replay.sv rtl/flu_icache_replay.sv
rtl/flu_icache_f2.sv rtl/flu_icache_f2.sv
rtl/flu_icache_inval.sv rtl/flu_icache_inval.sv
rtl/flu_icache_f3.sv rtl/flu_icache_f3.sv
rtl/flu_icache.sv rtl/flu_icache.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_icache_props.sv dv/formal/flu_icache_props.sv
dv/formal/flu_icache_bind.sv dv/formal/flu_icache_bind.sv
dv/formal/flu_icache_order_props.sv dv/formal/flu_icache_order_props.sv
dv/formal/flu_icache_order_bind.sv dv/formal/flu_icache_order_bind.sv
dv/formal/flu_icache_miss_props.sv dv/formal/flu_icache_miss_props.sv
dv/formal/flu_icache_miss_bind.sv dv/formal/flu_icache_miss_bind.sv
dv/formal/flu_icache_hit_props.sv dv/formal/flu_icache_hit_props.sv
dv/formal/flu_icache_hit_bind.sv dv/formal/flu_icache_hit_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_icache.sv dv/formal/flu_formal_reset_bind_icache.sv

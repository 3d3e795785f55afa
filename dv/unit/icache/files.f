rtl/flu_pkg.sv
rtl/flu_fetch_pkg.sv
rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv
rtl/flu_itlb.sv
rtl/flu_icache_miss.sv
rtl/flu_prefetch.sv
rtl/flu_icache_store.sv
rtl/flu_icache_replay.sv
rtl/flu_icache_f2.sv
rtl/flu_icache_inval.sv
rtl/flu_icache_f3.sv
rtl/flu_icache.sv
dv/macros/fakeram7_64x256.sv
dv/unit/icache/tb_icache_pkg.sv
dv/unit/icache/tb_icache_walker.sv
dv/unit/icache/tb_icache_l2.sv
dv/unit/icache/tb_icache.sv

rtl/flu_pkg.sv
rtl/flu_uop_cache_pkg.sv
dv/macros/fakeram7_64x256.sv
rtl/flu_ram_sp.sv
rtl/flu_uop_cache_fill.sv
rtl/flu_uop_cache_tags.sv
rtl/flu_uop_cache_records.sv
rtl/flu_uop_cache_pack.sv
rtl/flu_uop_cache.sv
dv/unit/uop_cache/tb_uop_cache.sv

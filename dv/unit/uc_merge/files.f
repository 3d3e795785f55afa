rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_uc_merge.sv
dv/unit/uc_merge/tb_uc_merge.sv

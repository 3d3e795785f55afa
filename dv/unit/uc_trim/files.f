rtl/flu_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_uc_trim.sv
dv/unit/uc_trim/tb_uc_trim.sv

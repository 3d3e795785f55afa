rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_ftq_path.sv
dv/unit/ftq_path/tb_ftq_path.sv

rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_uc_fill_stack.sv
rtl/flu_uc_fill_port.sv
dv/unit/uc_fill/tb_uc_fill.sv

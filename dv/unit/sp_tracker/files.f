rtl/flu_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_sp_tracker_sums.sv
rtl/flu_sp_tracker.sv
dv/unit/sp_tracker/tb_sp_tracker.sv

rtl/flu_pkg.sv
rtl/flu_reset_sync.sv
rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv
rtl/flu_top.sv

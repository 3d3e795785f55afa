rtl/flu_pkg.sv
rtl/flu_fusion.sv
dv/unit/fusion/tb_fusion.sv

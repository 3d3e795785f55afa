rtl/flu_pkg.sv
rtl/flu_bpu_pkg.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_512x8.sv
rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv
rtl/flu_l0_btb.sv
rtl/flu_btb.sv
rtl/flu_tage.sv
rtl/flu_ind_pred.sv
rtl/flu_ras.sv
rtl/flu_bpu_bp2.sv
rtl/flu_bpu.sv
dv/unit/bpu/tb_bpu.sv

-f rtl/flu.f
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_512x8.sv
dv/model/flu_ref_model.sv
dv/top/tb_pkg.sv
dv/top/tb_l2.sv
dv/top/tb_walker.sv
dv/top/tb_inval.sv
dv/top/tb_cfg.sv
dv/top/tb_events.sv
dv/top/tb_backend.sv
dv/top/tb_top.sv

rtl/flu_pkg.sv
rtl/flu_csr.sv
dv/unit/csr/tb_csr.sv

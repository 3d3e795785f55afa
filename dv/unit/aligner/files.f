rtl/flu_pkg.sv
rtl/flu_decode_pkg.sv
rtl/flu_predecode.sv
rtl/flu_aligner_slots.sv
rtl/flu_aligner_used.sv
rtl/flu_aligner.sv
dv/unit/aligner/tb_aligner.sv

rtl/flu_pkg.sv
rtl/flu_seq_pkg.sv
rtl/flu_seq_rom.sv
rtl/flu_seq_class.sv
rtl/flu_seq_desc.sv
rtl/flu_seq_step.sv
rtl/flu_seq_crack.sv
rtl/flu_seq_vtype.sv
rtl/flu_sequencer.sv
dv/unit/sequencer/seq_model_pkg.sv
dv/unit/sequencer/tb_sequencer.sv

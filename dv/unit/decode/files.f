rtl/flu_pkg.sv
rtl/flu_decode_pkg.sv
rtl/flu_seq_pkg.sv
rtl/flu_rvc_expand.sv
rtl/flu_decoder_vec.sv
rtl/flu_seq_class.sv
rtl/flu_decode_priv.sv
rtl/flu_decoder.sv
rtl/flu_decode.sv
dv/unit/decode/tb_decode.sv

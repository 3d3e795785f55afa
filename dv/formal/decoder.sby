[tasks]
prove

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_decoder rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_seq_pkg.sv rtl/flu_rvc_expand.sv rtl/flu_decoder_vec.sv rtl/flu_seq_class.sv rtl/flu_decode_priv.sv rtl/flu_decoder.sv dv/formal/flu_decoder_props.sv dv/formal/flu_decoder_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_decoder.sv
hierarchy -top flu_decoder
proc
setundef -undriven -anyseq
prep -top flu_decoder
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_decode_pkg.sv rtl/flu_decode_pkg.sv
rtl/flu_seq_pkg.sv rtl/flu_seq_pkg.sv
rtl/flu_rvc_expand.sv rtl/flu_rvc_expand.sv
rtl/flu_decoder_vec.sv rtl/flu_decoder_vec.sv
rtl/flu_seq_class.sv rtl/flu_seq_class.sv
rtl/flu_decode_priv.sv rtl/flu_decode_priv.sv
rtl/flu_decoder.sv rtl/flu_decoder.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_decoder_props.sv dv/formal/flu_decoder_props.sv
dv/formal/flu_decoder_bind.sv dv/formal/flu_decoder_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_decoder.sv dv/formal/flu_formal_reset_bind_decoder.sv

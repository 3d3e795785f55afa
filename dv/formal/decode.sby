[tasks]
prove
kind
bmc
cover

[options]
prove: mode prove
kind: mode prove
kind: depth 12
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 10
multiclock off

[engines]
prove: abc pdr
kind: smtbmc yices
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --blackboxed-module flu_decoder -DFLU_FORMAL -Irtl -Idv/formal --top flu_decode rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_seq_pkg.sv rtl/flu_rvc_expand.sv rtl/flu_decoder_vec.sv rtl/flu_seq_class.sv rtl/flu_decode_priv.sv rtl/flu_decoder.sv rtl/flu_decode.sv dv/formal/flu_decode_props.sv dv/formal/flu_decode_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_decode.sv
hierarchy -top flu_decode
proc
cutpoint -blackbox
setundef -undriven -anyseq
prep -top flu_decode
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
rtl/flu_decode.sv rtl/flu_decode.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_decode_props.sv dv/formal/flu_decode_props.sv
dv/formal/flu_decode_bind.sv dv/formal/flu_decode_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_decode.sv dv/formal/flu_formal_reset_bind_decode.sv

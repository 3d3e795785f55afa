[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4
multiclock off

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_fusion rtl/flu_pkg.sv rtl/flu_fusion.sv dv/formal/flu_fusion_props.sv dv/formal/flu_fusion_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_fusion.sv
prep -top flu_fusion
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_fusion.sv rtl/flu_fusion.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_fusion_props.sv dv/formal/flu_fusion_props.sv
dv/formal/flu_fusion_bind.sv dv/formal/flu_fusion_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_fusion.sv dv/formal/flu_formal_reset_bind_fusion.sv

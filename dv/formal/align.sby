[tasks]
prove free
bmc free
kept_prove kept
kept_bmc kept

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
kept_prove: mode prove
kept_bmc: mode bmc
kept_bmc: depth 9
multiclock off

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
kept_prove: abc pdr
kept_bmc: smtbmc bitwuzla

[script]
free: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_align_formal rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_predecode.sv rtl/flu_aligner_slots.sv rtl/flu_aligner_used.sv rtl/flu_aligner.sv dv/formal/flu_formal_reset.sv dv/formal/flu_align_formal.sv
kept: read_slang -G FinalKept=1 -DFLU_FORMAL -Irtl -Idv/formal --top flu_align_formal rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_predecode.sv rtl/flu_aligner_slots.sv rtl/flu_aligner_used.sv rtl/flu_aligner.sv dv/formal/flu_formal_reset.sv dv/formal/flu_align_formal.sv
prep -top flu_align_formal
memory_map
opt -fast

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_decode_pkg.sv rtl/flu_decode_pkg.sv
rtl/flu_predecode.sv rtl/flu_predecode.sv
rtl/flu_aligner_slots.sv rtl/flu_aligner_slots.sv
rtl/flu_aligner_used.sv rtl/flu_aligner_used.sv
rtl/flu_aligner.sv rtl/flu_aligner.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_align_formal.sv dv/formal/flu_align_formal.sv

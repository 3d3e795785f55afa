[tasks]
prove free
bmc free
timed_prove timed
timed_bmc timed

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
timed_prove: mode prove
timed_bmc: mode bmc
timed_bmc: depth 9
multiclock off

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
timed_prove: abc pdr
timed_bmc: smtbmc bitwuzla

[script]
free: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_align_formal rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_predecode.sv rtl/flu_aligner.sv dv/formal/flu_formal_reset.sv dv/formal/flu_align_formal.sv
timed: read_slang -G FinalKept=1 -DFLU_FORMAL -Irtl -Idv/formal --top flu_align_formal rtl/flu_pkg.sv rtl/flu_decode_pkg.sv rtl/flu_predecode.sv rtl/flu_aligner.sv dv/formal/flu_formal_reset.sv dv/formal/flu_align_formal.sv
prep -top flu_align_formal
memory_map
opt -fast

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_decode_pkg.sv rtl/flu_decode_pkg.sv
rtl/flu_predecode.sv rtl/flu_predecode.sv
rtl/flu_aligner.sv rtl/flu_aligner.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_align_formal.sv dv/formal/flu_align_formal.sv

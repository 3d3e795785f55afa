[tasks]
prove

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_uc_merge rtl/flu_pkg.sv rtl/flu_ftq_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_uc_merge.sv dv/formal/flu_merge_props.sv dv/formal/flu_merge_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_merge.sv
prep -top flu_uc_merge
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv rtl/flu_uop_cache_pkg.sv
rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_pkg.sv
rtl/flu_uc_merge.sv rtl/flu_uc_merge.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_merge_props.sv dv/formal/flu_merge_props.sv
dv/formal/flu_merge_bind.sv dv/formal/flu_merge_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_merge.sv dv/formal/flu_formal_reset_bind_merge.sv

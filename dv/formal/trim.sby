[tasks]
prove timing_set
order order_set
order_cover order_set

[options]
prove: mode prove
order: mode prove
order_cover: mode cover
order_cover: depth 6
multiclock off

[engines]
prove: abc pdr
order: abc pdr
order_cover: smtbmc bitwuzla

[script]
timing_set: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_uc_trim rtl/flu_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_uc_trim.sv dv/formal/flu_trim_props.sv dv/formal/flu_trim_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_trim.sv
order_set: read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_uc_trim rtl/flu_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_uc_trim.sv dv/formal/flu_trim_order_props.sv dv/formal/flu_trim_order_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_trim.sv
prep -top flu_uc_trim
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_uop_cache_pkg.sv rtl/flu_uop_cache_pkg.sv
rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_pkg.sv
rtl/flu_uc_trim.sv rtl/flu_uc_trim.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_trim_props.sv dv/formal/flu_trim_props.sv
dv/formal/flu_trim_bind.sv dv/formal/flu_trim_bind.sv
dv/formal/flu_trim_order_props.sv dv/formal/flu_trim_order_props.sv
dv/formal/flu_trim_order_bind.sv dv/formal/flu_trim_order_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_trim.sv dv/formal/flu_formal_reset_bind_trim.sv

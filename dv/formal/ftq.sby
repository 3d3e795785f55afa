[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
multiclock off

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_ftq rtl/flu_pkg.sv rtl/flu_ftq_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_ftq_store.sv rtl/flu_ftq_fetch.sv rtl/flu_ftq_path.sv rtl/flu_ftq_loop.sv rtl/flu_ftq_cut.sv rtl/flu_ftq_flush.sv rtl/flu_ftq_tail.sv rtl/flu_ftq_train.sv rtl/flu_ftq.sv dv/formal/flu_ftq_props.sv dv/formal/flu_ftq_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_ftq.sv dv/formal/flu_formal_uc_off.sv dv/formal/flu_formal_uc_off_bind_ftq.sv
prep -top flu_ftq

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv rtl/flu_uop_cache_pkg.sv
rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_pkg.sv
rtl/flu_ftq_store.sv rtl/flu_ftq_store.sv
rtl/flu_ftq_fetch.sv rtl/flu_ftq_fetch.sv
rtl/flu_ftq_path.sv rtl/flu_ftq_path.sv
rtl/flu_ftq_loop.sv rtl/flu_ftq_loop.sv
rtl/flu_ftq_cut.sv rtl/flu_ftq_cut.sv
rtl/flu_ftq_flush.sv rtl/flu_ftq_flush.sv
rtl/flu_ftq_tail.sv rtl/flu_ftq_tail.sv
rtl/flu_ftq_train.sv rtl/flu_ftq_train.sv
rtl/flu_ftq.sv rtl/flu_ftq.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_ftq_props.sv dv/formal/flu_ftq_props.sv
dv/formal/flu_ftq_bind.sv dv/formal/flu_ftq_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_ftq.sv dv/formal/flu_formal_reset_bind_ftq.sv
dv/formal/flu_formal_uc_off.sv dv/formal/flu_formal_uc_off.sv
dv/formal/flu_formal_uc_off_bind_ftq.sv dv/formal/flu_formal_uc_off_bind_ftq.sv

[tasks]
restart_prove prove restart_set
offuc_prove prove offuc_set
offuc_bmc bounded offuc_set
order_bmc bounded order_set
cover

[options]
prove: mode prove
bounded: mode bmc
offuc_bmc: depth 14
order_bmc: depth 12
cover: mode cover
cover: depth 14
multiclock off

[engines]
prove: abc pdr
bounded: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_ftq rtl/flu_pkg.sv rtl/flu_ftq_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_ftq_store.sv rtl/flu_ftq_fetch.sv rtl/flu_ftq_path.sv rtl/flu_ftq_loop.sv rtl/flu_ftq_cut.sv rtl/flu_ftq_flush.sv rtl/flu_ftq_tail.sv rtl/flu_ftq_train.sv rtl/flu_ftq.sv dv/formal/flu_ftq_props.sv dv/formal/flu_ftq_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_ftq.sv
prep -top flu_ftq
flatten
cover: chformal -assert -remove
cover: chformal -cover -remove flu_ftq/t:$check flu_ftq/u_ftq_props.Uc*_R flu_ftq/u_ftq_props.LoopExit_R %u %d
restart_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.RestartOffUcPath_P flu_ftq/u_ftq_props.RedirectWithFlush_P %u %d
offuc_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchOffUcPath_P flu_ftq/u_ftq_props.RedirectWithFlush_P %u %d
order_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchInOrder_P flu_ftq/u_ftq_props.FetchStopsInReplay_P flu_ftq/u_ftq_props.FetchAllocated_P flu_ftq/u_ftq_props.LoopInOrder_P flu_ftq/u_ftq_props.Uc* flu_ftq/u_ftq_props.AllocAtTail_P flu_ftq/u_ftq_props.RetireBehindTail_P flu_ftq/u_ftq_props.TailMatchesModel_P flu_ftq/u_ftq_props.RetireMatchesModel_P %u %u %u %u %u %u %u %u %d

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

[tasks]
order prove order_set
order_lemma prove order_lemma_set
restart prove restart_set
pc prove pc_set
progress prove progress_set
final prove final_set
order_bmc bounded order_set
restart_bmc bounded restart_set
pc_bmc bounded pc_set
progress_bmc bounded progress_set
final_bmc bounded final_set
all_bmc bounded
cover

[options]
prove: mode prove
bounded: mode bmc
order_bmc: depth 14
restart_bmc: depth 15
pc_bmc: depth 12
progress_bmc: depth 15
final_bmc: depth 18
all_bmc: depth 16
cover: mode cover
cover: depth 20
multiclock off

[engines]
prove: abc pdr
bounded: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_ftq rtl/flu_pkg.sv rtl/flu_ftq_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_ftq_store.sv rtl/flu_ftq_fetch.sv rtl/flu_ftq_path.sv rtl/flu_ftq_loop.sv rtl/flu_ftq_cut.sv rtl/flu_ftq_flush.sv rtl/flu_ftq_tail.sv rtl/flu_ftq_train.sv rtl/flu_ftq.sv dv/formal/flu_ftq_props.sv dv/formal/flu_ftq_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_ftq.sv dv/formal/flu_formal_uc_off.sv dv/formal/flu_formal_uc_off_bind_ftq.sv
prep -top flu_ftq
prove: flatten
bounded: flatten
cover: flatten
cover: chformal -cover -remove flu_ftq/u_ftq_props.Uc*_R
order_lemma_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchInOrder_P flu_ftq/u_ftq_props.FetchStopsInReplay_P flu_ftq/u_ftq_props.FetchAllocated_P flu_ftq/u_ftq_props.LoopInOrder_P flu_ftq/u_ftq_props.Uc* flu_ftq/u_ftq_props.AllocAtTail_P flu_ftq/u_ftq_props.RetireBehindTail_P flu_ftq/u_ftq_props.TailMatchesModel_P flu_ftq/u_ftq_props.RetireMatchesModel_P flu_ftq/u_ftq_props.RedirectWithFlush_P flu_ftq/u_ftq_props.FetchRestartOnce_P %u %u %u %u %u %u %u %u %u %u %d
order_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchInOrder_P flu_ftq/u_ftq_props.FetchStopsInReplay_P flu_ftq/u_ftq_props.FetchAllocated_P flu_ftq/u_ftq_props.LoopInOrder_P flu_ftq/u_ftq_props.Uc* flu_ftq/u_ftq_props.AllocAtTail_P flu_ftq/u_ftq_props.RetireBehindTail_P flu_ftq/u_ftq_props.TailMatchesModel_P flu_ftq/u_ftq_props.RetireMatchesModel_P %u %u %u %u %u %u %u %u %d
restart_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchRestartOnce_P flu_ftq/u_ftq_props.RestartNextCycle_P %u %d
pc_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchRestartPc_P flu_ftq/u_ftq_props.FetchPc_P %u %d
progress_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.FetchWithinBound_P %d
final_set: chformal -assert -remove flu_ftq/t:$check flu_ftq/u_ftq_props.PartialFlushKeepsFinal_P %d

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

rtl/flu_pkg.sv
rtl/flu_fetch_pkg.sv
rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_bpu_pkg.sv
rtl/flu_decode_pkg.sv
rtl/flu_seq_pkg.sv
rtl/flu_reset_sync.sv
rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv
rtl/flu_csr.sv
rtl/flu_ftq_store.sv
rtl/flu_ftq_fetch.sv
rtl/flu_ftq_path.sv
rtl/flu_uop_queue_pkg.sv
rtl/flu_ftq_loop.sv
rtl/flu_ftq_cut.sv
rtl/flu_ftq_flush.sv
rtl/flu_ftq_tail.sv
rtl/flu_ftq_train.sv
rtl/flu_ftq.sv
rtl/flu_l0_btb.sv
rtl/flu_btb.sv
rtl/flu_tage.sv
rtl/flu_ind_pred.sv
rtl/flu_ras.sv
rtl/flu_bpu_bp2.sv
rtl/flu_bpu.sv
rtl/flu_itlb.sv
rtl/flu_icache_miss.sv
rtl/flu_prefetch.sv
rtl/flu_icache_store.sv
rtl/flu_icache_replay.sv
rtl/flu_icache_f2.sv
rtl/flu_icache_inval.sv
rtl/flu_icache_f3.sv
rtl/flu_icache.sv
rtl/flu_predecode.sv
rtl/flu_aligner_slots.sv
rtl/flu_aligner_used.sv
rtl/flu_aligner.sv
rtl/flu_rvc_expand.sv
rtl/flu_decoder_vec.sv
rtl/flu_seq_class.sv
rtl/flu_decode_priv.sv
rtl/flu_decoder.sv
rtl/flu_decode.sv
rtl/flu_fusion.sv
rtl/flu_seq_rom.sv
rtl/flu_seq_desc.sv
rtl/flu_seq_step.sv
rtl/flu_seq_crack.sv
rtl/flu_seq_vtype.sv
rtl/flu_sequencer.sv
rtl/flu_sp_tracker_sums.sv
rtl/flu_sp_tracker.sv
rtl/flu_uop_queue_table.sv
rtl/flu_uop_queue_stream.sv
rtl/flu_uop_queue_replay.sv
rtl/flu_uop_queue_xfer.sv
rtl/flu_uop_queue_loop.sv
rtl/flu_uop_queue.sv
rtl/flu_uop_cache_tags.sv
rtl/flu_uop_cache_records.sv
rtl/flu_uop_cache_fill.sv
rtl/flu_uop_cache_pack.sv
rtl/flu_uop_cache.sv
rtl/flu_uc_merge.sv
rtl/flu_uc_trim.sv
rtl/flu_uc_fill_stack.sv
rtl/flu_uc_fill_port.sv
rtl/flu_top.sv

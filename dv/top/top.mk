# ============================================================================
# top.mk
# Top-level tests of the front end
# ============================================================================

include dv/tests/programs.mk

TOP_DIR   := $(BUILD)/top
TOP_FILES := dv/top/files.f

# Test name and the program it runs
TOP_TESTS := straight_ipc:straight \
             mispredict_latency:latency \
             mispredict_latency_uop_cache:latency \
             hot_loop:hotloop \
             taken_l0:taken \
             taken_main_btb:taken \
             straddle_fault:straddle \
             illegal:illegal \
             system_rom:system \
             vector_crack:vector \
             backpressure:latency \
             reset_traffic:latency \
             ras_repair:ras \
             fence_i_fill:fencei \
             asid_switch:asid \
             fusion_sp:fusesp \
             sp_adjust_trap:fusesp \
             inval_fetch:smc \
             inval_fill:smc \
             inval_retry:smc \
             fence_i_line:smcfence \
             axi_error:axierr \
             parity:straight \
             sfence_walk:sv48 \
             straight_fused:straight \
             latency_fused:latency \
             hotloop_fused:hotloop \
             taken_fused:taken \
             straddle_fused:straddle \
             illegal_fused:illegal \
             system_fused:system \
             vector_fused:vector \
             ras_fused:ras \
             fencei_fused:fencei \
             asid_fused:asid \
             reset_walk:sv48 \
             trap_sp_adjust:trapsp \
             sfence_remap:sfremap \
             hot_fuse_20:hotf20 \
             hot_fuse_24:hotf24 \
             hot_fuse_28:hotf28 \
             hot_wide_24:hotw24 \
             uc_two_ways:ucwide \
             latency_uc_straddle:latency \
             uc_trim_bp2:uctrim \
             uc_stale_hint:ucstale \
             uc_vtype_exit:ucvtype \
             uc_cold_loop:uccold \
             uc_straddle_switch:ucstraddle \
             uc_carried_patch:uccarry \
             uc_btb_alias:ucalias \
             uc_fence_i_fill:ucfencei \
             uc_inval_race:ucrace \
             uc_evict:ucevict \
             uc_check_inval:ucchk \
             uc_reset_delivery:hotloop \
             uc_asid_alias:ucasid \
             straight_uc:straight \
             inval_fetch_uc:smc \
             inval_fill_uc:smc \
             inval_retry_uc:smc \
             fence_i_line_uc:smcfence \
             fence_i_fill_uc:fencei \
             asid_switch_uc:asid \
             fusion_sp_uc:fusesp \
             ras_repair_uc:ras \
             backpressure_uc:latency \
             sfence_remap_uc:sfremap \
             hot_loop_lb:hotloop \
             hot_loop_lb_legacy:hotloop \
             lb_exit:lbexit \
             lb_call:lbcall \
             lb_fence_i:lbfence \
             lb_inval:hotloop \
             vsetvl_tags:vtags \
             masked_fma:vfma \
             hot_loop_0:hoto0 \
             hot_loop_4:hoto4 \
             hot_loop_8:hoto8 \
             hot_loop_12:hoto12 \
             hot_loop_16:hoto16 \
             uc_parity:ucparity \
             uc_vtype_return:ucvret \
             uc_jump_lost:ucjump \
             noncanonical_sv48:canon48 \
             noncanonical_bare:canonbare \
             vtype_trap_return:vtrap \
             vsetvl_loop:vsetloop \
             vsetvl_after:vsetafter \
             vtype_restore:vrestore \
             walk_faults:sv48 \
             inval_last_beat:smc \
             inval_last_beat_uc:smc \
             axi_error_straddle:axistraddle \
             sp_disable:spoff \
             priv_checks:priv \
             priv_checks_uc:priv \
             lb_many_entries:lbmany \
             uc_vector_loop:ucvloop \
             uc_cold_refill:uccref \
             uc_alt_end:ucalt \
             uc_vtype_tag_life:ucvtag \
             uc_fence_i_target:ucfitgt \
             uc_sfence_target:ucsftgt \
             uc_inval_sweep:ucchk \
             straddle_loop:strloop \
             straddle_loop_no_uc:strloop \
             fusion_sp_no_uc:fusesp \
             fence_i_fill_no_uc:fencei \
             asid_switch_no_uc:asid \
             ras_repair_no_uc:ras \
             uc_jump_lost_l0_off:ucjump \
             uc_bank_collide:ucbank \
             uc_long_end:uclong \
             uc_flip_target:ucflip \
             uc_overlap_switch:ucoverlap \
             uc_long_target:ucltgt \
             vsetvl_eight:vtag8 \
             fault_stop:faultstop \
             priv_fault_stop:priv \
             vsetivli_reserved:vsetimm \
             uc_fuse_disable:fuseoff \
             uc_fusion_off:fuseoff \
             uc_vtype_kept:ucvkeep \
             sync_rom_count:syncrom \
             sp_csr_head:spcsr \
             sp_csr_head_uc:spcsr \
             inval_prefetch:linewalk \
             jal_end_inval:jalend \
             jal_end_cold:jalcold \
             restart_fill_latency:branchy \
             sweep_restart:sweep \
             jal_end_sweep:jalsweep \
             uc_straddle_head:hoth2 \
             hot_straddle_50:hots50 \
             hot_random_14:hotr1 \
             hot_random_27:hotr2 \
             hot_random_32:hotr3 \
             hot_random_40:hotr4 \
             hot_random_20:hotr5 \
             hot_random_lb_27:hotr2 \
             hot_random_lb_32:hotr3 \
             lb_carry_run:lbcarry \
             straddle_inval_retire:strinv \
             ftq_tail_h1:ftqt1 \
             ftq_tail_h2:ftqt2 \
             ftq_tail_h3:ftqt3 \
             ftq_tail_h4:ftqt4 \
             ftq_tail_h5:ftqt5 \
             ftq_tail_h6:ftqt6 \
             ftq_tail_h7:ftqt7 \
             ftq_tail_slow_h1:ftqt1 \
             ftq_tail_slow_h2:ftqt2 \
             ftq_tail_slow_h3:ftqt3 \
             ftq_tail_slow_h4:ftqt4 \
             ftq_tail_slow_h5:ftqt5 \
             ftq_tail_slow_h6:ftqt6 \
             ftq_tail_slow_h7:ftqt7 \
             ftq_tail_legacy_h1:ftqt1 \
             ftq_tail_legacy_h2:ftqt2 \
             ftq_tail_legacy_h3:ftqt3 \
             ftq_tail_legacy_h4:ftqt4 \
             ftq_tail_legacy_h5:ftqt5 \
             ftq_tail_legacy_h6:ftqt6 \
             ftq_tail_legacy_h7:ftqt7 \
             lb_exit_vset:lbvset \
             hot_random_12:hotr6 \
             hot_random_24:hotr7 \
             hot_random_36:hotr8 \
             ftq_tail_alias:ftqalias \
             ftq_tail_alias_slow:ftqalias \
             rom_target_latency:romtgt \
             rom_target_latency_uc:romtgt \
             fault_stop_end:faultend \
             fault_stop_flush:faultflush \
             fault_stop_flush_uc:faultflush \
             seq_target_latency:seqtgt \
             seq_target_latency_uc:seqtgt \
             ftq_room_restart:ftqroom \
             false_hit_straddle:falsehit \
             false_hit_straddle_uc:falsehit \
             false_hit_asid:falseasid \
             false_hit_asid_uc:falseasid \
             hot_lb_wrap_carry:lbwrap \
             hot_lb_half_25:lbh25 \
             hot_lb_half_33:lbh33 \
             hot_lb_half_40:lbh40 \
             hot_lb_long_105:lbl105 \
             hot_lb_long_90:lbl90 \
             hot_lb_csr:lbrom \
             hot_lb_sp_delta:lbsp \
             uc_tail_carry:uctail \
             shape_uop_cache:shape1 \
             shape_loop_buffer:shape2 \
             shape_legacy:shape3 \
             shape_legacy_lb:shape4 \
             shape_backpressure:shape4 \
             shape_backpressure_lb:shape1 \
             shape_wrong_path:shape2 \
             shape_restart_uop_cache:shape2 \
             shape_restart_legacy:shape3 \
             shape_restart_quiet:shape1 \
             shape_fault_stop:shapef1 \
             shape_fault_stop_lb:shapef2 \
             shape_fault_stop_backpressure:shapef3 \
             shape_fault_stop_legacy:shapef1 \
             shape_fault_sweep:shapef4 \
             shape_fault_sweep_legacy:shapef4 \
             shape_rewrite:shapew1 \
             shape_rewrite_lb:shapew2 \
             shape_rewrite_legacy:shapew1 \
             shape_rewrite_backpressure:shapew2 \
             shape_rewrite_inside:shapew3 \
             shape_rewrite_inside_legacy:shapew3 \
             shape_asid:shapea1 \
             shape_asid_legacy:shapea1 \
             shape_fault_flush:shapef4 \
             shape_fault_flush_legacy:shapef4 \
             shape_tail:shapet1 \
             shape_tail_lb:shapet2 \
             shape_tail_legacy:shapet1 \
             shape_tail_backpressure:shapet2 \
             shape_tail_restart:shapet1 \
             shape_tail_restart_lb:shapet2 \
             shape_tail_restart_quiet:shapet1 \
             shape_fault_return:shapef4 \
             shape_fault_return_no_uc:shapef4 \
             shape_fault_return_uc:shapef4 \
             restart_beat_latency:branchy \
             restart_uc_straddle:branchy \
             uc_tail_restart:uctailx \
             restart_beat_hang:branchy \
             restart_pair_taken:pairtaken \
             restart_pair_jump:pairjump \
             sync_csr_jump:syncjmp \
             sync_sp_sites:syncsp \
             sync_sp_sites_uc:syncsp \
             sync_sp_sites_lb:syncsp \
             sync_sp_restart:syncsp \
             sync_sp_trap:syncsp \
             sync_sp_random:syncrnd \
             restart_run_legacy:rrun1 \
             restart_run_uop_cache:rrun2 \
             restart_run_l0_off:rrun3 \
             restart_run_report:beatrun \
             hot_lb_long_73:hotl1 \
             hot_lb_long_200:hotl2 \
             hot_lb_rom:hotl3 \
             hot_lb_stack:hotl4 \
             hot_lb_vsetvl:hotl5 \
             hot_lb_nested:hotl6 \
             hot_long_200:hotl2 \
             hot_rom:hotl3 \
             restart_beat_run:beatcold

# Tests listed in dv/top/known_failures fail for a reason given in the
# README's known issues. Such a failure is reported and does not fail the
# target; any other failure does.
KNOWN_FAILURES := $(shell grep -v '^\#' dv/top/known_failures 2>/dev/null | cut -d' ' -f1)

.PHONY: top-tests
top-tests: programs check-tools
	@mkdir -p $(TOP_DIR)
	@passed=0; failed=0; known=0; \
	for entry in $(TOP_TESTS); do \
	  test=$${entry%%:*}; program=$${entry##*:}; log=$(TOP_DIR)/$$test.log; \
	  if $(call sim_run,$(TOP_FILES),tb_top,$(SEED),$$log,+test=$$test +program=$(PROGRAM_DIR)/$$program \
	       +seed=$(SEED) $(call sim_random_init,$(SEED),flu_top)) && grep -q "^TEST PASSED" $$log; then \
	    echo "PASS top $$test"; passed=$$((passed + 1)); \
	  elif echo " $(KNOWN_FAILURES) " | grep -q " $$test "; then \
	    echo "KNOWN FAIL top $$test (see $$log and the README's known issues)"; known=$$((known + 1)); \
	  else \
	    echo "FAIL top $$test (see $$log)"; grep -E "ERROR|FATAL|result:" $$log | head -5; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$known known failures, $$failed failed"; \
	test $$failed -eq 0

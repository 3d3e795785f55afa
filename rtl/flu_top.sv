// ============================================================================
// flu_top.sv
// Fluela-IFU instruction front end, top level
// ============================================================================

module flu_top
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // --------------------------------------------------------------------------
  // Rename
  // --------------------------------------------------------------------------
  output logic [RenameWidth-1:0]      rename_valid_o,
  output rename_uop_t                 rename_uop_o [RenameWidth],
  input  logic                        rename_ready_i,

  // --------------------------------------------------------------------------
  // Resolution, retire, trap and redirect
  // --------------------------------------------------------------------------
  input  logic                        resolve_valid_i,
  output logic                        resolve_ready_o,
  input  resolve_t                    resolve_i,

  input  logic                        retire_valid_i,
  output logic                        retire_ready_o,
  input  ftq_ptr_t                    retire_ftq_i,

  input  logic                        redirect_valid_i,
  output logic                        redirect_ready_o,
  input  redirect_t                   redirect_i,

  // --------------------------------------------------------------------------
  // Page-table walker
  // --------------------------------------------------------------------------
  output logic                        walk_req_valid_o,
  input  logic                        walk_req_ready_i,
  output walk_req_t                   walk_req_o,

  input  logic                        walk_resp_valid_i,
  output logic                        walk_resp_ready_o,
  input  walk_resp_t                  walk_resp_i,

  // --------------------------------------------------------------------------
  // AXI4 read master
  // --------------------------------------------------------------------------
  output logic                        axi_ar_valid_o,
  input  logic                        axi_ar_ready_i,
  output logic [PaWidth-1:0]          axi_ar_addr_o,
  output logic [MissIdWidth-1:0]      axi_ar_id_o,
  output logic [7:0]                  axi_ar_len_o,
  output logic [2:0]                  axi_ar_size_o,
  output logic [1:0]                  axi_ar_burst_o,
  output logic [3:0]                  axi_ar_cache_o,
  output logic [2:0]                  axi_ar_prot_o,

  input  logic                        axi_r_valid_i,
  output logic                        axi_r_ready_o,
  input  logic [AxiDataWidth-1:0]     axi_r_data_i,
  input  logic [MissIdWidth-1:0]      axi_r_id_i,
  input  logic [1:0]                  axi_r_resp_i,
  input  logic                        axi_r_last_i,

  // --------------------------------------------------------------------------
  // Line invalidate
  // --------------------------------------------------------------------------
  input  logic                        inval_valid_i,
  output logic                        inval_ready_o,
  input  line_addr_t                  inval_line_i,

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------
  input  logic                        cfg_valid_i,
  output logic                        cfg_ready_o,
  input  logic                        cfg_write_i,
  input  logic [CfgAddrWidth-1:0]     cfg_addr_i,
  input  logic [CfgDataWidth-1:0]     cfg_wdata_i,
  output logic                        cfg_rvalid_o,
  output logic [CfgDataWidth-1:0]     cfg_rdata_o,

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  output event_t                      events_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic rst_sync_n;

  flu_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Internal nets
  // --------------------------------------------------------------------------

  logic                    path_idle;
  logic                    lb_flushed;
  logic                    lb_lock_valid;
  ftq_ptr_t                lb_lock_ftq;
  vstate_t                 lb_lock_vstate;
  sp_delta_t               lb_lock_sp_delta;
  logic [LoopStream-1:0]   lb_entry_valid;
  lb_entry_t               lb_entry [LoopStream];
  logic [1:0]              lb_entry_take;
  logic                    lb_exit_valid;
  lb_exit_t                lb_exit;
  logic                    lb_active;
  logic                    lb_restart;
  sp_delta_t               lb_restart_sp_delta;
  vstate_t                 lb_restart_vstate;

  cfg_t                    cfg;
  context_t                context_now;
  logic                    fence_i;
  logic                    sfence_valid;
  sfence_t                 sfence;
  fetch_flush_t            fetch_flush;
  logic                    flush_all;

  logic [PredWindows-1:0]  bp_alloc_valid;
  bp_window_t              bp_alloc [PredWindows];
  logic                    bp_alloc_ready;
  ftq_ptr_t                bp_alloc_ftq;
  logic                    bp1_update_valid;
  bp_update_t              bp1_update;
  logic [PredWindows-1:0]  bp2_update_valid;
  bp_update_t              bp2_update [PredWindows];
  logic                    bp_restart_valid;
  bp_restart_t             bp_restart;
  logic                    bp_train_valid;
  bp_train_t               bp_train;
  logic                    bp_train_ready;
  logic                    bp1_override;
  logic                    bp2_override;
  logic                    sweep_busy;

  logic                    fetch_req_valid;
  fetch_req_t              fetch_req;
  logic                    fetch_req_ready;
  logic                    prefetch_valid;
  vaddr_t                  prefetch_pc;
  logic                    prefetch_ready;
  logic                    fetch_resp_valid;
  fetch_resp_t             fetch_resp;
  logic                    fetch_resp_ready;

  logic                    ic_evict_valid;
  ic_ref_t                 ic_evict;
  logic                    ic_flush_all;
  logic                    icache_miss;
  logic                    itlb_miss;
  logic                    tag_parity_error;
  logic                    data_parity_error;

  logic                    window_valid;
  flu_decode_pkg::pd_window_t window;
  logic                    window_ready;
  ftq_ptr_t                align_info_ptr [FetchBufWindows];
  ftq_info_t               align_info [FetchBufWindows];

  logic [DecodeWidth-1:0]  slot_valid;
  inst_slot_t              slot [DecodeWidth];
  logic                    slot_ready;

  logic [DecodeWidth-1:0]  dec_valid;
  dec_uop_t                dec [DecodeWidth];
  logic                    dec_ready;
  logic                    dec_redirect_valid;
  dec_redirect_t           dec_redirect;
  logic [DecodeWidth-1:0]  dec_cf_valid;
  dec_cf_t                 dec_cf [DecodeWidth];

  logic [DecodeWidth-1:0]  fused_valid;
  dec_uop_t                fused [DecodeWidth];
  logic                    fused_ready;
  logic                    fuse_suppress_q;

  logic [DeliverWidth-1:0] seq_valid;
  logic [DeliverWidth-1:0] seq_sp;
  uq_uop_t                 seq [DeliverWidth];
  logic                    seq_ready;

  logic                    restore_valid;
  vstate_t                 restore_vstate;
  sp_delta_t               restore_sp_delta;
  ftq_ptr_t                restore_ftq;
  logic                    vtype_return_valid;
  vset_tag_t               vtype_return_tag;
  vtype_t                  vtype_return;
  logic                    seq_ckpt_valid;
  ftq_ptr_t                seq_ckpt_ftq;
  vstate_t                 seq_ckpt_vstate;
  sp_delta_t               seq_ckpt_sp_delta;

  logic [DeliverWidth-1:0] uq_valid;
  uq_uop_t                 uq [DeliverWidth];
  logic                    uq_ready;
  ftq_ptr_t                out_info_ptr [RenameWidth];
  ftq_info_t               out_info [RenameWidth];

  logic                    decode_redirect;
  logic                    backend_redirect;
  logic [3:0]              seq_uops_rom;
  logic [3:0]              uops_decoder;
  logic [3:0]              uops_rom;
  logic [3:0]              uops_uop_cache;
  logic [3:0]              uops_loop;
  logic [2:0]              rename_empty_slots;

  logic [UcLookupPorts-1:0]   uc_lookup_valid;
  uc_lookup_t                 uc_lookup [UcLookupPorts];
  logic [UcLookupPorts-1:0]   uc_lookup_resp_valid;
  uc_lookup_resp_t            uc_lookup_resp [UcLookupPorts];
  logic [FtqDepth-1:0]        uc_record_live;
  logic [UcReqPorts-1:0]      uc_req_valid;
  uc_req_t                    uc_req [UcReqPorts];
  logic [UcReqCountWidth-1:0] uc_req_take;
  logic                       uc_flush_valid;
  ftq_ptr_t                   uc_flush_from;
  fetch_flush_t               uc_fetch_flush;
  logic                       uc_dlv_valid;
  uc_beat_t                   uc_dlv;
  logic                       uc_dlv_ready;
  logic                       uc_fill_valid;
  uc_fill_t                   uc_fill;
  logic                       uc_check_miss;

  logic                       restart_now;
  logic                       flush_back_now;
  path_mode_e                 path_mode;
  ftq_ptr_t                   path_head;
  ftq_ptr_t                   uc_base;
  ftq_ptr_t                   legacy_base;
  logic                       trim_active;
  logic                       switch_carry_in;
  logic                       merge_uc_source;
  ftq_ptr_t                   trim_ftq;
  logic                       pair_taken;
  ftq_mask_t                  hint_hit;
  logic                       suppress_valid;
  ftq_ptr_t                   suppress_ftq;
  logic                       legacy_flush;
  logic                       uc_drop;
  logic                       uc_drop_all;
  logic                       legacy_restore;
  vstate_t                    legacy_vstate;
  fetch_flush_t               legacy_fetch_flush;
  logic                       legacy_flush_all;
  ftq_ptr_t                   aux_info_ptr [AuxInfoPorts];
  ftq_info_t                  aux_info [AuxInfoPorts];
  logic                       path_switch;
  logic                       uop_cache_miss;

  logic                       carry_out_valid;
  ftq_ptr_t                   carry_out_ftq;

  logic [DeliverWidth-1:0]    merge_valid;
  uq_uop_t                    merge [DeliverWidth];
  logic                       merge_ready;
  vstate_t                    merge_vstate;
  logic                       merge_tag_use_valid;
  sp_delta_t                  merge_rel     [DeliverWidth];
  logic [DeliverWidth-1:0]    merge_abs;
  logic [DeliverWidth-1:0]    merge_reset;
  uc_beat_entry_t             merge_entry   [DeliverWidth];
  logic [DeliverWidth-1:0]    merge_end;
  sp_delta_t                  merge_net     [UcBeatEntries];
  logic [UcBeatEntries-1:0]   merge_net_abs;
  vset_tag_t                  merge_tag_use_tag;
  ftq_ptr_t                   merge_tag_use_ftq;
  logic                       merge_carry;
  logic                       merge_pass_valid;
  ftq_ptr_t                   merge_pass_next;
  logic                       merge_fail_valid;
  ftq_ptr_t                   merge_fail_ftq;
  logic                       merge_fail_carried;
  logic                       legacy_last_valid;
  ftq_ptr_t                   legacy_last_ftq;
  parcel_t                    legacy_last_end;
  logic                       head_record_valid;
  uc_record_t                 head_record;
  logic                       fill_take;
  vstate_t                    fill_vstate;

  logic [DeliverWidth-1:0]    tracked_valid;
  uq_uop_t                    tracked [DeliverWidth];
  logic                       tracked_ready;
  sp_delta_t                  tracked_start_delta;
  vstate_t                    tracked_start_vstate;
  logic                       trim_cut;
  logic                       trim_carry_clear;
  sp_delta_t                  trim_delta;
  vstate_t                    trim_vstate;
  logic                       trim_done;
  logic                       trim_pass;
  logic                       trim_split;
  parcel_t                    trim_split_parcel;

  logic                       sp_ckpt_valid;
  ftq_ptr_t                   sp_ckpt_ftq;
  sp_delta_t                  sp_ckpt_delta;
  vstate_t                    sp_ckpt_vstate;

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------

  // Started once the first trap-and-redirect transfer is taken
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      started_q <= 1'b0;
    end else if (redirect_valid_i && redirect_ready_o) begin
      started_q <= 1'b1;
    end
  end

  flu_csr u_csr (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .cfg_valid_i       (cfg_valid_i),
    .cfg_ready_o       (cfg_ready_o),
    .cfg_write_i       (cfg_write_i),
    .cfg_addr_i        (cfg_addr_i),
    .cfg_wdata_i       (cfg_wdata_i),
    .cfg_rvalid_o      (cfg_rvalid_o),
    .cfg_rdata_o       (cfg_rdata_o),
    .cfg_o             (cfg),
    .status_started_i  (started_q),
    .status_bp_ready_i (!sweep_busy)
  );

  // --------------------------------------------------------------------------
  // Fetch target queue
  // --------------------------------------------------------------------------

  flu_ftq u_ftq (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .resolve_valid_i      (resolve_valid_i),
    .resolve_ready_o      (resolve_ready_o),
    .resolve_i            (resolve_i),
    .retire_valid_i       (retire_valid_i),
    .retire_ready_o       (retire_ready_o),
    .retire_ftq_i         (retire_ftq_i),
    .redirect_valid_i     (redirect_valid_i),
    .redirect_ready_o     (redirect_ready_o),
    .redirect_i           (redirect_i),
    .bp_alloc_valid_i     (bp_alloc_valid),
    .bp_alloc_i           (bp_alloc),
    .bp_alloc_ready_o     (bp_alloc_ready),
    .bp_alloc_ftq_o       (bp_alloc_ftq),
    .bp1_update_valid_i   (bp1_update_valid),
    .bp1_update_i         (bp1_update),
    .bp2_update_valid_i   (bp2_update_valid),
    .bp2_update_i         (bp2_update),
    .bp_restart_valid_o   (bp_restart_valid),
    .bp_restart_o         (bp_restart),
    .bp_train_valid_o     (bp_train_valid),
    .bp_train_o           (bp_train),
    .bp_train_ready_i     (bp_train_ready),
    .fetch_req_valid_o    (fetch_req_valid),
    .fetch_req_o          (fetch_req),
    .fetch_req_ready_i    (fetch_req_ready),
    .prefetch_valid_o     (prefetch_valid),
    .prefetch_pc_o        (prefetch_pc),
    .prefetch_ready_i     (prefetch_ready),
    .fetch_flush_o        (fetch_flush),
    .flush_all_o          (flush_all),
    .context_o            (context_now),
    .fence_i_o            (fence_i),
    .sfence_valid_o       (sfence_valid),
    .sfence_o             (sfence),
    .align_info_ptr_i     (align_info_ptr),
    .align_info_o         (align_info),
    .out_info_ptr_i       (out_info_ptr),
    .out_info_o           (out_info),
    .dec_redirect_valid_i (dec_redirect_valid),
    .dec_redirect_i       (dec_redirect),
    .dec_cf_valid_i       (dec_cf_valid),
    .dec_cf_i             (dec_cf),
    .seq_ckpt_valid_i     (sp_ckpt_valid),
    .seq_ckpt_ftq_i       (sp_ckpt_ftq),
    .seq_ckpt_vstate_i    (sp_ckpt_vstate),
    .seq_ckpt_sp_delta_i  (sp_ckpt_delta),
    .restore_valid_o      (restore_valid),
    .restore_vstate_o     (restore_vstate),
    .restore_sp_delta_o   (restore_sp_delta),
    .restore_ftq_o        (restore_ftq),
    .vtype_return_valid_o (vtype_return_valid),
    .vtype_return_tag_o   (vtype_return_tag),
    .vtype_return_o       (vtype_return),
    .refetch_ptr_i        (bp_alloc_ftq),
    .refetch_vstate_o     (),
    .refetch_sp_delta_o   (),
    .cfg_i                (cfg),
    .uc_lookup_valid_o    (uc_lookup_valid),
    .uc_lookup_o          (uc_lookup),
    .uc_lookup_resp_valid_i(uc_lookup_resp_valid),
    .uc_lookup_resp_i     (uc_lookup_resp),
    .uc_record_live_i     (uc_record_live),
    .uc_req_valid_o       (uc_req_valid),
    .uc_req_o             (uc_req),
    .uc_req_take_i        (uc_req_take),
    .uc_flush_valid_o     (uc_flush_valid),
    .uc_flush_from_o      (uc_flush_from),
    .merge_vstate_i       (merge_vstate),
    .merge_carry_i        (merge_carry),
    .uc_pass_valid_i      (merge_pass_valid),
    .uc_pass_next_i       (merge_pass_next),
    .uc_fail_valid_i      (merge_fail_valid),
    .uc_fail_ftq_i        (merge_fail_ftq),
    .uc_fail_carried_i    (merge_fail_carried),
    .trim_done_i          (trim_done),
    .trim_pass_i          (trim_pass),
    .trim_split_i         (trim_split),
    .trim_split_parcel_i  (trim_split_parcel),
    .legacy_last_valid_i  (legacy_last_valid),
    .legacy_last_ftq_i    (legacy_last_ftq),
    .legacy_last_end_i    (legacy_last_end),
    .carry_out_valid_i    (carry_out_valid),
    .carry_out_ftq_i      (carry_out_ftq),
    .restart_now_o        (restart_now),
    .flush_back_now_o     (flush_back_now),
    .path_mode_o          (path_mode),
    .path_head_o          (path_head),
    .uc_base_o            (uc_base),
    .legacy_base_o        (legacy_base),
    .trim_active_o        (trim_active),
    .carry_in_o           (switch_carry_in),
    .uc_source_o          (merge_uc_source),
    .trim_ftq_o           (trim_ftq),
    .pair_taken_o         (pair_taken),
    .hint_hit_o           (hint_hit),
    .suppress_valid_o     (suppress_valid),
    .suppress_ftq_o       (suppress_ftq),
    .legacy_flush_o       (legacy_flush),
    .legacy_restore_o     (legacy_restore),
    .legacy_vstate_o      (legacy_vstate),
    .uc_drop_o            (uc_drop),
    .uc_drop_all_o        (uc_drop_all),
    .lb_lock_valid_i      (lb_lock_valid),
    .lb_lock_ftq_i        (lb_lock_ftq),
    .lb_lock_vstate_i     (lb_lock_vstate),
    .lb_lock_sp_delta_i   (lb_lock_sp_delta),
    .lb_entry_valid_o     (lb_entry_valid),
    .lb_entry_o           (lb_entry),
    .lb_entry_take_i      (lb_entry_take),
    .lb_exit_valid_i      (lb_exit_valid),
    .lb_exit_i            (lb_exit),
    .lb_active_i          (lb_active),
    .lb_restore_o         (lb_restart),
    .lb_restore_sp_delta_o(lb_restart_sp_delta),
    .lb_restore_vstate_o  (lb_restart_vstate),
    .lb_flushed_o         (lb_flushed),
    .aux_info_ptr_i       (aux_info_ptr),
    .aux_info_o           (aux_info),
    .path_switch_o        (path_switch),
    .uop_cache_miss_o     (uop_cache_miss),
    .decode_redirect_o    (decode_redirect),
    .backend_redirect_o   (backend_redirect)
  );

  // --------------------------------------------------------------------------
  // Branch prediction
  // --------------------------------------------------------------------------

  flu_bpu u_bpu (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .cfg_i              (cfg),
    .bp_alloc_valid_o   (bp_alloc_valid),
    .bp_alloc_o         (bp_alloc),
    .bp_alloc_ready_i   (bp_alloc_ready),
    .bp_alloc_ftq_i     (bp_alloc_ftq),
    .bp1_update_valid_o (bp1_update_valid),
    .bp1_update_o       (bp1_update),
    .bp2_update_valid_o (bp2_update_valid),
    .bp2_update_o       (bp2_update),
    .bp_restart_valid_i (bp_restart_valid),
    .bp_restart_i       (bp_restart),
    .bp_train_valid_i   (bp_train_valid),
    .bp_train_i         (bp_train),
    .bp_train_ready_o   (bp_train_ready),
    .bp1_override_o     (bp1_override),
    .bp2_override_o     (bp2_override),
    .sweep_busy_o       (sweep_busy)
  );

  // --------------------------------------------------------------------------
  // ITLB, I-cache, miss buffers and prefetch
  // --------------------------------------------------------------------------

  flu_icache u_icache (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .fetch_req_valid_i   (fetch_req_valid),
    .fetch_req_ready_o   (fetch_req_ready),
    .fetch_req_i         (fetch_req),
    .fetch_resp_valid_o  (fetch_resp_valid),
    .fetch_resp_ready_i  (fetch_resp_ready),
    .fetch_resp_o        (fetch_resp),
    .fetch_flush_i       (legacy_fetch_flush),
    .back_restart_i      (flush_back_now),
    .context_i           (context_now),
    .fence_i_i           (fence_i),
    .sfence_valid_i      (sfence_valid),
    .sfence_i            (sfence),
    .cfg_i               (cfg),
    .prefetch_valid_i    (prefetch_valid),
    .prefetch_pc_i       (prefetch_pc),
    .prefetch_ready_o    (prefetch_ready),
    .walk_req_valid_o    (walk_req_valid_o),
    .walk_req_ready_i    (walk_req_ready_i),
    .walk_req_o          (walk_req_o),
    .walk_resp_valid_i   (walk_resp_valid_i),
    .walk_resp_ready_o   (walk_resp_ready_o),
    .walk_resp_i         (walk_resp_i),
    .axi_ar_valid_o      (axi_ar_valid_o),
    .axi_ar_ready_i      (axi_ar_ready_i),
    .axi_ar_addr_o       (axi_ar_addr_o),
    .axi_ar_id_o         (axi_ar_id_o),
    .axi_ar_len_o        (axi_ar_len_o),
    .axi_ar_size_o       (axi_ar_size_o),
    .axi_ar_burst_o      (axi_ar_burst_o),
    .axi_ar_cache_o      (axi_ar_cache_o),
    .axi_ar_prot_o       (axi_ar_prot_o),
    .axi_r_valid_i       (axi_r_valid_i),
    .axi_r_ready_o       (axi_r_ready_o),
    .axi_r_data_i        (axi_r_data_i),
    .axi_r_id_i          (axi_r_id_i),
    .axi_r_resp_i        (axi_r_resp_i),
    .axi_r_last_i        (axi_r_last_i),
    .inval_valid_i       (inval_valid_i),
    .inval_ready_o       (inval_ready_o),
    .inval_line_i        (inval_line_i),
    .ic_evict_valid_o    (ic_evict_valid),
    .ic_evict_o          (ic_evict),
    .ic_flush_all_o      (ic_flush_all),
    .icache_miss_o       (icache_miss),
    .itlb_miss_o         (itlb_miss),
    .tag_parity_error_o  (tag_parity_error),
    .data_parity_error_o (data_parity_error)
  );

  // --------------------------------------------------------------------------
  // Predecode and aligner
  // --------------------------------------------------------------------------

  flu_predecode u_predecode (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .fetch_resp_valid_i (fetch_resp_valid),
    .fetch_resp_i       (fetch_resp),
    .fetch_resp_ready_o (fetch_resp_ready),
    .fetch_flush_i      (legacy_fetch_flush),
    .win_valid_o        (window_valid),
    .win_o              (window),
    .win_ready_i        (window_ready)
  );

  flu_aligner u_aligner (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .win_valid_i      (window_valid),
    .win_i            (window),
    .win_ready_o      (window_ready),
    .align_info_ptr_o (align_info_ptr),
    .align_info_i     (align_info),
    .slot_valid_o     (slot_valid),
    .slot_o           (slot),
    .slot_ready_i     (slot_ready),
    .fetch_flush_i    (legacy_fetch_flush),
    .carry_out_valid_o(carry_out_valid),
    .carry_out_ftq_o  (carry_out_ftq)
  );

  // --------------------------------------------------------------------------
  // Decoders
  // --------------------------------------------------------------------------

  flu_decode u_decode (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .slot_valid_i         (slot_valid),
    .slot_i               (slot),
    .slot_ready_o         (slot_ready),
    .dec_valid_o          (dec_valid),
    .dec_o                (dec),
    .dec_ready_i          (dec_ready),
    .dec_redirect_valid_o (dec_redirect_valid),
    .dec_redirect_o       (dec_redirect),
    .dec_cf_valid_o       (dec_cf_valid),
    .dec_cf_o             (dec_cf),
    .flush_all_i          (legacy_flush_all),
    .fetch_flush_i        (legacy_fetch_flush),
    .context_i            (context_now),
    .cfg_i                (cfg)
  );

  // --------------------------------------------------------------------------
  // Macro-op fusion
  // --------------------------------------------------------------------------

  // Armed by a fusion-suppress refetch, in step with its flush
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fuse_suppress_q <= 1'b0;
    end else begin
      fuse_suppress_q <= redirect_valid_i && redirect_ready_o
                         && (redirect_i.kind == RDR_FUSE_SUPPRESS);
    end
  end

  flu_fusion u_fusion (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .dec_valid_i     (dec_valid),
    .dec_i           (dec),
    .dec_ready_o     (dec_ready),
    .dec_valid_o     (fused_valid),
    .dec_o           (fused),
    .dec_ready_i     (fused_ready),
    .cfg_i           (cfg),
    .context_i       (context_now),
    .fuse_suppress_i (fuse_suppress_q),
    .flush_all_i     (legacy_flush_all)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  flu_sequencer #(
    .OutputStage (1'b0)
  ) u_sequencer (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .dec_valid_i          (fused_valid),
    .dec_i                (fused),
    .dec_ready_o          (fused_ready),
    .uq_valid_o           (seq_valid),
    .uq_o                 (seq),
    .uq_sp_o              (seq_sp),
    .uq_ready_i           (seq_ready),
    .flush_all_i          (legacy_flush_all),
    .restore_valid_i      (restore_valid || legacy_restore),
    .restore_vstate_i     (legacy_restore ? legacy_vstate : restore_vstate),
    .restore_sp_delta_i   (legacy_restore ? '0 : restore_sp_delta),
    .restore_ftq_i        (legacy_restore ? legacy_base : restore_ftq),
    .restore_switch_i     (legacy_restore),
    .vtype_return_valid_i (vtype_return_valid),
    .vtype_return_tag_i   (vtype_return_tag),
    .vtype_return_i       (vtype_return),
    .retire_valid_i       (retire_valid_i && retire_ready_o),
    .retire_ftq_i         (retire_ftq_i),
    .uc_vstate_i          (merge_vstate),
    .uc_use_valid_i       (merge_tag_use_valid),
    .uc_use_tag_i         (merge_tag_use_tag),
    .uc_use_ftq_i         (merge_tag_use_ftq),
    .seq_ckpt_valid_o     (seq_ckpt_valid),
    .seq_ckpt_ftq_o       (seq_ckpt_ftq),
    .seq_ckpt_vstate_o    (seq_ckpt_vstate),
    .seq_ckpt_sp_delta_o  (seq_ckpt_sp_delta),
    .uops_rom_o           (seq_uops_rom)
  );

  // --------------------------------------------------------------------------
  // Legacy path flush
  // --------------------------------------------------------------------------

  // A path switch clears the legacy path, which then holds at most uops of
  // entries that the uop cache delivers, and reloads the sequencer's vtype
  always_comb begin
    legacy_fetch_flush       = fetch_flush;
    legacy_fetch_flush.valid = fetch_flush.valid || legacy_flush;
    legacy_fetch_flush.all   = fetch_flush.all || legacy_flush;
  end

  assign legacy_flush_all = flush_all || legacy_flush;

  // --------------------------------------------------------------------------
  // Uop cache
  // --------------------------------------------------------------------------

  // The unit takes restarts in their own cycle, the predictor's partial
  // flushes a cycle later, and drops the deliveries of an entry that failed
  // its check
  always_comb begin
    uc_fetch_flush = '0;
    if (fetch_flush.valid && !fetch_flush.all) begin
      uc_fetch_flush = fetch_flush;
    end
    if (uc_flush_valid) begin
      if (!uc_fetch_flush.valid || ftq_older(uc_flush_from, uc_fetch_flush.from)) begin
        uc_fetch_flush.from = uc_flush_from;
      end
      uc_fetch_flush.valid = 1'b1;
    end
    if (restart_now) begin
      uc_fetch_flush.valid = 1'b1;
      uc_fetch_flush.all   = 1'b1;
    end
  end

  flu_uop_cache u_uop_cache (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .cfg_i               (cfg),
    .context_i           (context_now),
    .lookup_valid_i      (uc_lookup_valid),
    .lookup_i            (uc_lookup),
    .lookup_resp_valid_o (uc_lookup_resp_valid),
    .lookup_resp_o       (uc_lookup_resp),
    .req_valid_i         (uc_req_valid),
    .req_i               (uc_req),
    .req_take_o          (uc_req_take),
    .dlv_valid_o         (uc_dlv_valid),
    .dlv_o               (uc_dlv),
    .dlv_ready_i         (uc_dlv_ready),
    .fill_valid_i        (uc_fill_valid),
    .fill_i              (uc_fill),
    .ic_evict_valid_i    (ic_evict_valid),
    .ic_evict_i          (ic_evict),
    .ic_flush_all_i      (ic_flush_all),
    .fence_i_i           (fence_i),
    .sfence_valid_i      (sfence_valid),
    .flush_all_i         (flush_back_now),
    .fetch_flush_i       (uc_fetch_flush),
    .uop_cache_miss_o    (uc_check_miss),
    .record_live_o       (uc_record_live)
  );

  // --------------------------------------------------------------------------
  // Merge of both paths
  // --------------------------------------------------------------------------

  flu_uc_merge u_merge (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .mode_i              (path_mode),
    .uc_source_i         (merge_uc_source),
    .uc_base_i           (uc_base),
    .legacy_base_i       (legacy_base),
    .flush_all_i         (flush_all),
    .legacy_flush_i      (legacy_flush),
    .seq_hold_i          (uc_drop_all),
    .restore_valid_i     (restore_valid || lb_restart),
    .restore_vstate_i    (lb_restart ? lb_restart_vstate : restore_vstate),
    .return_valid_i      (vtype_return_valid),
    .return_tag_i        (vtype_return_tag),
    .return_vtype_i      (vtype_return),
    .seq_valid_i         (seq_valid),
    .seq_i               (seq),
    .seq_ready_o         (seq_ready),
    .dlv_valid_i         (uc_dlv_valid),
    .dlv_i               (uc_dlv),
    .dlv_ready_o         (uc_dlv_ready),
    .out_valid_o         (merge_valid),
    .out_o               (merge),
    .out_ready_i         (merge_ready),
    .out_rel_o           (merge_rel),
    .out_abs_o           (merge_abs),
    .out_reset_o         (merge_reset),
    .out_entry_o         (merge_entry),
    .out_end_o           (merge_end),
    .out_net_o           (merge_net),
    .out_net_abs_o       (merge_net_abs),
    .trim_cut_i          (trim_cut),
    .trim_carry_clear_i  (trim_carry_clear),
    .trim_vstate_i       (trim_vstate),
    .carry_in_i          (switch_carry_in),
    .trim_ftq_i          (trim_ftq),
    .record_valid_o      (head_record_valid),
    .record_o            (head_record),
    .vstate_o            (merge_vstate),
    .carry_o             (merge_carry),
    .pass_valid_o        (merge_pass_valid),
    .pass_next_o         (merge_pass_next),
    .fail_valid_o        (merge_fail_valid),
    .fail_ftq_o          (merge_fail_ftq),
    .fail_carried_o      (merge_fail_carried),
    .legacy_last_valid_o (legacy_last_valid),
    .legacy_last_ftq_o   (legacy_last_ftq),
    .legacy_last_end_o   (legacy_last_end),
    .fill_take_o         (fill_take),
    .fill_vstate_o       (fill_vstate),
    .tag_use_valid_o     (merge_tag_use_valid),
    .tag_use_tag_o       (merge_tag_use_tag),
    .tag_use_ftq_o       (merge_tag_use_ftq)
  );

  // --------------------------------------------------------------------------
  // Stack-pointer tracker
  // --------------------------------------------------------------------------

  flu_sp_tracker u_sp_tracker (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .uq_valid_i         (merge_valid),
    .uq_i               (merge),
    .uq_ready_o         (merge_ready),
    .seq_sp_i           (seq_sp),
    .uc_rel_i           (merge_rel),
    .uc_abs_i           (merge_abs),
    .uc_reset_i         (merge_reset),
    .uc_entry_i         (merge_entry),
    .uc_end_i           (merge_end),
    .uc_net_i           (merge_net),
    .uc_net_abs_i       (merge_net_abs),
    .uq_valid_o         (tracked_valid),
    .uq_o               (tracked),
    .uq_ready_i         (tracked_ready),
    .flush_all_i        (flush_all || lb_restart),
    .restore_valid_i    (restore_valid || lb_restart),
    .restore_sp_delta_i (lb_restart ? lb_restart_sp_delta : restore_sp_delta),
    .restore_vstate_i   (lb_restart ? lb_restart_vstate : restore_vstate),
    .cfg_i              (cfg),
    .cut_valid_i        (trim_cut),
    .cut_delta_i        (trim_delta),
    .cut_vstate_i       (trim_vstate),
    .out_start_delta_o  (tracked_start_delta),
    .out_start_vstate_o (tracked_start_vstate),
    .sp_ckpt_valid_o    (sp_ckpt_valid),
    .sp_ckpt_ftq_o      (sp_ckpt_ftq),
    .sp_ckpt_delta_o    (sp_ckpt_delta),
    .sp_ckpt_vstate_o   (sp_ckpt_vstate)
  );

  // --------------------------------------------------------------------------
  // Trim stage
  // --------------------------------------------------------------------------

  assign aux_info_ptr[0] = trim_ftq;

  flu_uc_trim u_trim (
    .clk_i          (clk_i),
    .rst_ni         (rst_sync_n),
    .flush_all_i    (flush_all),
    .in_valid_i     (tracked_valid),
    .in_i           (tracked),
    .in_ready_o     (tracked_ready),
    .start_delta_i  (tracked_start_delta),
    .start_vstate_i (tracked_start_vstate),
    .out_valid_o    (uq_valid),
    .out_o          (uq),
    .out_ready_i    (uq_ready),
    .active_i       (trim_active),
    .ftq_i          (trim_ftq),
    .pair_taken_i   (pair_taken),
    .info_i         (aux_info[0]),
    .record_valid_i (head_record_valid),
    .record_i       (head_record),
    .inval_i        ((inval_valid_i && inval_ready_o) || ic_evict_valid || ic_flush_all),
    .drop_i         (uc_drop),
    .drop_all_i     (uc_drop_all),
    .cut_o          (trim_cut),
    .carry_clear_o  (trim_carry_clear),
    .cut_delta_o    (trim_delta),
    .cut_vstate_o   (trim_vstate),
    .done_o         (trim_done),
    .pass_o         (trim_pass),
    .split_o        (trim_split),
    .split_parcel_o (trim_split_parcel)
  );

  // --------------------------------------------------------------------------
  // Fill former
  // --------------------------------------------------------------------------

  flu_uc_fill_port u_fill_port (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .context_i         (context_now),
    .flush_all_i       (flush_all),
    .alloc_valid_i     (bp_alloc_valid & {PredWindows{bp_alloc_ready}}),
    .alloc_ftq_i       (bp_alloc_ftq),
    .fetch_resp_fire_i (fetch_resp_valid && fetch_resp_ready),
    .fetch_resp_i      (fetch_resp),
    .carry_out_valid_i (carry_out_valid),
    .carry_out_ftq_i   (carry_out_ftq),
    .hint_hit_i        (hint_hit),
    .suppress_valid_i  (suppress_valid),
    .suppress_ftq_i    (suppress_ftq),
    .ic_evict_valid_i  (ic_evict_valid),
    .ic_evict_i        (ic_evict),
    .ic_flush_all_i    (ic_flush_all),
    .fence_i_i         (fence_i),
    .sfence_valid_i    (sfence_valid),
    .take_i            (fill_take),
    .valid_i           (seq_valid),
    .uops_i            (seq),
    .sp_i              (seq_sp),
    .vstate_i          (fill_vstate),
    .info_ptr_o        (aux_info_ptr[1:2]),
    .info_i            (aux_info[1:2]),
    .fill_valid_o      (uc_fill_valid),
    .fill_o            (uc_fill)
  );

  // --------------------------------------------------------------------------
  // Uop queue and rename output
  // --------------------------------------------------------------------------

  // Nothing of the dropped path remains behind the fetch stages
  assign path_idle = lb_flushed && !(|dec_valid) && !(|fused_valid) && !(|seq_valid) &&
                     !(|merge_valid) && !(|tracked_valid) && !(|uq_valid) && !uc_dlv_valid;

  flu_uop_queue u_uop_queue (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .uq_valid_i           (uq_valid),
    .uq_i                 (uq),
    .uq_ready_o           (uq_ready),
    .flush_all_i          (flush_all),
    .decode_redirect_i    (decode_redirect),
    .path_idle_i          (path_idle),
    .context_i            (context_now),
    .cfg_i                (cfg),
    .rename_valid_o       (rename_valid_o),
    .rename_uop_o         (rename_uop_o),
    .rename_ready_i       (rename_ready_i),
    .out_info_ptr_o       (out_info_ptr),
    .out_info_i           (out_info),
    .lb_lock_valid_o      (lb_lock_valid),
    .lb_lock_ftq_o        (lb_lock_ftq),
    .lb_lock_vstate_o     (lb_lock_vstate),
    .lb_lock_sp_delta_o   (lb_lock_sp_delta),
    .lb_entry_valid_i     (lb_entry_valid),
    .lb_entry_i           (lb_entry),
    .lb_entry_take_o      (lb_entry_take),
    .lb_exit_valid_o      (lb_exit_valid),
    .lb_exit_o            (lb_exit),
    .lb_active_o          (lb_active),
    .uops_decoder_o       (uops_decoder),
    .uops_rom_o           (uops_rom),
    .uops_uop_cache_o     (uops_uop_cache),
    .uops_loop_o          (uops_loop),
    .rename_empty_slots_o (rename_empty_slots)
  );

  // ROM uops are counted at the rename transfer instead of at the sequencer,
  // and the entry start values come from the tracker
  logic unused_outputs;

  assign unused_outputs = ^{seq_uops_rom, seq_ckpt_valid, seq_ckpt_ftq, seq_ckpt_vstate,
                            seq_ckpt_sp_delta, uc_check_miss, path_head};

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always_comb begin
    events_o                    = '0;
    events_o.uops_uop_cache     = uops_uop_cache;
    events_o.uops_decoder       = uops_decoder;
    events_o.uops_rom           = uops_rom;
    events_o.uops_loop          = uops_loop;
    events_o.rename_empty_slots = rename_empty_slots;
    events_o.icache_miss        = icache_miss;
    events_o.uop_cache_miss     = uop_cache_miss;
    events_o.path_switch        = path_switch;
    events_o.itlb_miss          = itlb_miss;
    events_o.tag_parity_error   = tag_parity_error;
    events_o.data_parity_error  = data_parity_error;
    events_o.bp1_override       = bp1_override;
    events_o.bp2_override       = bp2_override;
    events_o.decode_redirect    = decode_redirect;
    events_o.backend_redirect   = backend_redirect;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(RenameValidContiguous_A,
              ((rename_valid_o + RenameWidth'(1)) & rename_valid_o) == '0)

`ifndef SYNTHESIS
  // Delivery stop after a fault uop at rename. A transfer in the cycle of
  // the back end's redirect belongs to the flushed path.
  logic                   back_restart;
  logic [RenameWidth-1:0] rename_fault;
  logic                   fault_sent_q;

  assign back_restart = (redirect_valid_i && redirect_ready_o) ||
                        (resolve_valid_i && resolve_ready_o && (resolve_i.kind == RES_MISPREDICT));

  for (genvar k = 0; k < RenameWidth; k++) begin : g_rename_fault
    assign rename_fault[k] = rename_valid_o[k] && (rename_uop_o[k].uop.cls == CLS_FAULT);
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fault_sent_q <= 1'b0;
    end else if (back_restart) begin
      fault_sent_q <= 1'b0;
    end else if (rename_ready_i && (|rename_fault)) begin
      fault_sent_q <= 1'b1;
    end
  end

  `FLU_ASSERT(FaultLastAtRename_A, ((rename_fault << 1) & rename_valid_o) == '0)
  `FLU_ASSERT(NoUopAfterFault_A,
              (fault_sent_q && !back_restart) |-> !((|rename_valid_o) && rename_ready_i))
`endif

endmodule

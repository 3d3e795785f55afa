// ============================================================================
// flu_ftq.sv
// Fetch target queue, redirect and flush control
// ============================================================================

module flu_ftq
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
  import flu_uop_queue_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Resolution, retire, trap and redirect
  // --------------------------------------------------------------------------
  input  logic                         resolve_valid_i,
  output logic                         resolve_ready_o,
  input  resolve_t                     resolve_i,

  input  logic                         retire_valid_i,
  output logic                         retire_ready_o,
  input  ftq_ptr_t                     retire_ftq_i,

  input  logic                         redirect_valid_i,
  output logic                         redirect_ready_o,
  input  redirect_t                    redirect_i,

  // --------------------------------------------------------------------------
  // Predictor
  // --------------------------------------------------------------------------
  input  logic [PredWindows-1:0]       bp_alloc_valid_i,
  input  bp_window_t                   bp_alloc_i          [PredWindows],
  output logic                         bp_alloc_ready_o,
  output ftq_ptr_t                     bp_alloc_ftq_o,

  input  logic                         bp1_update_valid_i,
  input  bp_update_t                   bp1_update_i,
  input  logic [PredWindows-1:0]       bp2_update_valid_i,
  input  bp_update_t                   bp2_update_i        [PredWindows],

  output logic                         bp_restart_valid_o,
  output bp_restart_t                  bp_restart_o,

  output logic                         bp_train_valid_o,
  output bp_train_t                    bp_train_o,
  input  logic                         bp_train_ready_i,

  // --------------------------------------------------------------------------
  // Fetch side
  // --------------------------------------------------------------------------
  output logic                         fetch_req_valid_o,
  output fetch_req_t                   fetch_req_o,
  input  logic                         fetch_req_ready_i,

  output logic                         prefetch_valid_o,
  output vaddr_t                       prefetch_pc_o,
  input  logic                         prefetch_ready_i,

  output fetch_flush_t                 fetch_flush_o,
  output logic                         flush_all_o,

  output context_t                     context_o,
  output logic                         fence_i_o,
  output logic                         sfence_valid_o,
  output sfence_t                      sfence_o,

  // --------------------------------------------------------------------------
  // Entry read ports
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     align_info_ptr_i    [FetchBufWindows],
  output ftq_info_t                    align_info_o        [FetchBufWindows],
  input  ftq_ptr_t                     out_info_ptr_i      [RenameWidth],
  output ftq_info_t                    out_info_o          [RenameWidth],

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  input  logic                         dec_redirect_valid_i,
  input  dec_redirect_t                dec_redirect_i,
  input  logic [DecodeWidth-1:0]       dec_cf_valid_i,
  input  dec_cf_t                      dec_cf_i            [DecodeWidth],

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  input  logic                         seq_ckpt_valid_i,
  input  ftq_ptr_t                     seq_ckpt_ftq_i,
  input  vstate_t                      seq_ckpt_vstate_i,
  input  sp_delta_t                    seq_ckpt_sp_delta_i,

  output logic                         restore_valid_o,
  output vstate_t                      restore_vstate_o,
  output sp_delta_t                    restore_sp_delta_o,
  output ftq_ptr_t                     restore_ftq_o,

  output logic                         vtype_return_valid_o,
  output vset_tag_t                    vtype_return_tag_o,
  output vtype_t                       vtype_return_o,

  input  ftq_ptr_t                     refetch_ptr_i,
  output vstate_t                      refetch_vstate_o,
  output sp_delta_t                    refetch_sp_delta_o,

  // --------------------------------------------------------------------------
  // Uop-cache path
  // --------------------------------------------------------------------------
  input  cfg_t                         cfg_i,
  output logic [UcLookupPorts-1:0]     uc_lookup_valid_o,
  output uc_lookup_t                   uc_lookup_o         [UcLookupPorts],
  input  logic [UcLookupPorts-1:0]     uc_lookup_resp_valid_i,
  input  uc_lookup_resp_t              uc_lookup_resp_i    [UcLookupPorts],
  input  ftq_mask_t                    uc_record_live_i,
  output logic [UcReqPorts-1:0]        uc_req_valid_o,
  output uc_req_t                      uc_req_o            [UcReqPorts],
  input  logic [UcReqCountWidth-1:0]   uc_req_take_i,
  output logic                         uc_flush_valid_o,
  output ftq_ptr_t                     uc_flush_from_o,

  input  vstate_t                      merge_vstate_i,
  input  logic                         merge_carry_i,
  input  logic                         uc_pass_valid_i,
  input  ftq_ptr_t                     uc_pass_next_i,
  input  logic                         uc_fail_valid_i,
  input  ftq_ptr_t                     uc_fail_ftq_i,
  input  logic                         uc_fail_carried_i,
  input  logic                         trim_done_i,
  input  logic                         trim_pass_i,
  input  logic                         trim_split_i,
  input  parcel_t                      trim_split_parcel_i,
  input  logic                         legacy_last_valid_i,
  input  ftq_ptr_t                     legacy_last_ftq_i,
  input  parcel_t                      legacy_last_end_i,
  input  logic                         carry_out_valid_i,
  input  ftq_ptr_t                     carry_out_ftq_i,

  output logic                         restart_now_o,
  output logic                         flush_back_now_o,
  output path_mode_e                   path_mode_o,
  output ftq_ptr_t                     path_head_o,
  output ftq_ptr_t                     uc_base_o,
  output ftq_ptr_t                     legacy_base_o,
  output logic                         trim_active_o,
  output logic                         carry_in_o,
  output logic                         uc_source_o,
  output ftq_ptr_t                     trim_ftq_o,
  output logic                         pair_taken_o,
  output ftq_mask_t                    hint_hit_o,
  output logic                         suppress_valid_o,
  output ftq_ptr_t                     suppress_ftq_o,
  output logic                         legacy_flush_o,
  output logic                         legacy_restore_o,
  output vstate_t                      legacy_vstate_o,
  output logic                         uc_drop_o,
  output logic                         uc_drop_all_o,

  input  logic                         lb_lock_valid_i,
  input  ftq_ptr_t                     lb_lock_ftq_i,
  input  vstate_t                      lb_lock_vstate_i,
  input  sp_delta_t                    lb_lock_sp_delta_i,
  output logic [LoopStream-1:0]        lb_entry_valid_o,
  output lb_entry_t                    lb_entry_o          [LoopStream],
  input  logic [1:0]                   lb_entry_take_i,
  input  logic                         lb_exit_valid_i,
  input  lb_exit_t                     lb_exit_i,
  input  logic                         lb_active_i,
  output logic                         lb_restore_o,
  output sp_delta_t                    lb_restore_sp_delta_o,
  output vstate_t                      lb_restore_vstate_o,
  output logic                         lb_flushed_o,

  input  ftq_ptr_t                     aux_info_ptr_i      [AuxInfoPorts],
  output ftq_info_t                    aux_info_o          [AuxInfoPorts],

  output logic                         path_switch_o,
  output logic                         uop_cache_miss_o,

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  output logic                         decode_redirect_o,
  output logic                         backend_redirect_o
);

`include "flu_assert.svh"

  localparam int unsigned InfoPorts    = FetchBufWindows + RenameWidth + 2 + PathInfoPorts +
                                         AuxInfoPorts + LoopStream;
  localparam int unsigned OutPort      = FetchBufWindows;
  localparam int unsigned FetchPort    = FetchBufWindows + RenameWidth;
  localparam int unsigned PrefetchPort = FetchPort + 1;
  localparam int unsigned PathPort     = PrefetchPort + 1;
  localparam int unsigned AuxPort      = PathPort + PathInfoPorts;
  localparam int unsigned LoopPort     = AuxPort + AuxInfoPorts;
  localparam int unsigned AllocLimit   = FtqDepth - PredWindows;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  logic          started_q;

  ftq_ptr_t      head_q;
  ftq_ptr_t      head_d;
  ftq_ptr_t      retire_q;
  ftq_ptr_t      retire_d;
  ftq_ptr_t      tail_q;
  ftq_ptr_t      tail_d;

  ftq_count_t    used;
  logic          alloc_space;
  ftq_live_t     live;

  assign used        = ftq_distance(head_q, tail_q);
  assign alloc_space = (used <= ftq_count_t'(AllocLimit));
  assign live        = ftq_live_bounds(head_q, tail_q);

  // --------------------------------------------------------------------------
  // Port handshakes
  // --------------------------------------------------------------------------

  logic redirect_fire;
  logic resolve_fire;
  logic retire_fire;

  // The back-end ports never stall outside reset
  assign resolve_ready_o  = rst_ni;
  assign retire_ready_o   = rst_ni;
  assign redirect_ready_o = rst_ni;

  assign redirect_fire = redirect_valid_i && redirect_ready_o;
  assign resolve_fire  = resolve_valid_i && resolve_ready_o;
  assign retire_fire   = retire_valid_i && retire_ready_o;

  // --------------------------------------------------------------------------
  // Entry storage
  // --------------------------------------------------------------------------

  logic [PredWindows-1:0]  alloc_fire;
  logic [UpdatePorts-1:0]  update_take;
  logic [UpdatePorts-1:0]  update_valid;
  bp_update_t              update_data    [UpdatePorts];
  logic                    cut_valid;
  ftq_cut_t                cut;
  logic [DecodeWidth-1:0]  branch_take;
  logic                    seq_take;
  logic                    untrain_valid;

  logic                    lb_hold;
  logic                    lb_lock;
  ftq_ptr_t                lb_lock_ftq;
  logic                    lb_exit;
  ftq_ptr_t                lb_exit_ftq;
  logic                    lb_follow;
  ftq_ptr_t                lb_base;
  ftq_ptr_t                info_ptr       [InfoPorts];
  ftq_info_t               info           [InfoPorts];
  ftq_mask_t               train_flags;
  ftq_slot_t               train_pick;
  bp_train_t               train_record;
  ftq_slot_t               ckpt_ftq;
  bp_ckpt_t                ckpt_read;
  window_addr_t            branch_window;
  ftq_ptr_t                fetch_ptr;
  ftq_ptr_t                prefetch_ptr;

  assign update_data[0]  = bp1_update_i;
  assign update_valid[0] = bp1_update_valid_i;
  for (genvar k = 0; k < PredWindows; k++) begin : g_bp2
    assign update_data[k+1]  = bp2_update_i[k];
    assign update_valid[k+1] = bp2_update_valid_i[k];
  end

  for (genvar port = 0; port < FetchBufWindows; port++) begin : g_align
    assign info_ptr[port]     = align_info_ptr_i[port];
    assign align_info_o[port] = info[port];
  end

  for (genvar port = 0; port < RenameWidth; port++) begin : g_out
    assign info_ptr[OutPort+port] = out_info_ptr_i[port];
    assign out_info_o[port]       = info[OutPort+port];
  end

  assign info_ptr[FetchPort]    = fetch_ptr;
  assign info_ptr[PrefetchPort] = prefetch_ptr;

  ftq_ptr_t  path_info_ptr [PathInfoPorts];
  ftq_info_t path_info     [PathInfoPorts];

  for (genvar port = 0; port < PathInfoPorts; port++) begin : g_path_info
    assign info_ptr[PathPort+port] = path_info_ptr[port];
    assign path_info[port]         = info[PathPort+port];
  end

  ftq_ptr_t  loop_info_ptr [LoopStream];

  for (genvar port = 0; port < LoopStream; port++) begin : g_loop_info
    assign info_ptr[LoopPort+port] = loop_info_ptr[port];
  end

  for (genvar port = 0; port < AuxInfoPorts; port++) begin : g_aux_info
    assign info_ptr[AuxPort+port] = aux_info_ptr_i[port];
    assign aux_info_o[port]       = info[AuxPort+port];
  end

  flu_ftq_store #(
    .InfoPorts (InfoPorts)
  ) u_store (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .alloc_write_i      (alloc_space),
    .alloc_ftq_i        (tail_q.idx),
    .alloc_i            (bp_alloc_i),
    .update_take_i      (update_take),
    .update_valid_i     (update_valid),
    .update_i           (update_data),
    .cut_valid_i        (cut_valid),
    .cut_i              (cut),
    .branch_valid_i     (branch_take),
    .branch_i           (dec_cf_i),
    .seq_valid_i        (seq_take),
    .seq_ftq_i          (seq_ckpt_ftq_i.idx),
    .seq_vstate_i       (seq_ckpt_vstate_i),
    .seq_sp_delta_i     (seq_ckpt_sp_delta_i),
    .untrain_valid_i    (untrain_valid),
    .untrain_ftq_i      (redirect_i.ftq.idx),
    .head_i             (head_q),
    .tail_i             (tail_q),
    .info_ptr_i         (info_ptr),
    .info_o             (info),
    .train_o            (train_flags),
    .train_ftq_i        (train_pick),
    .train_record_o     (train_record),
    .ckpt_ftq_i         (ckpt_ftq),
    .ckpt_o             (ckpt_read),
    .branch_ftq_i       (resolve_i.ftq.idx),
    .branch_window_o    (branch_window),
    .refetch_ftq_i      (refetch_ptr_i.idx),
    .refetch_vstate_o   (refetch_vstate_o),
    .refetch_sp_delta_o (refetch_sp_delta_o)
  );

  // --------------------------------------------------------------------------
  // Flush select and restart
  // --------------------------------------------------------------------------

  logic                    decode_quiet;
  logic                    resolve_cut;
  logic                    decode_cut;
  logic                    src_resolve;
  logic                    src_decode;
  logic                    restart_take;
  logic                    flush_back;
  logic [UpdatePorts-1:0]  override_rank;
  logic [UpdatePorts-1:0]  override_pick;
  logic                    override_any;
  ftq_ptr_t                override_tail  [UpdatePorts];
  ftq_ptr_t                restart_tail;
  ftq_ptr_t                restart_next;
  vaddr_t                  restart_pc;
  logic                    restart_noncanonical;
  vaddr_t                  resolve_return;
  ftq_ptr_t                retire_step;
  ftq_ptr_t                decode_tail;

  flu_ftq_flush u_flush (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .redirect_fire_i        (redirect_fire),
    .redirect_i             (redirect_i),
    .resolve_fire_i         (resolve_fire),
    .resolve_i              (resolve_i),
    .resolve_return_i       (resolve_return),
    .dec_redirect_valid_i   (dec_redirect_valid_i),
    .dec_redirect_i         (dec_redirect_i),
    .decode_quiet_i         (decode_quiet),
    .update_valid_i         (update_valid),
    .update_i               (update_data),
    .head_i                 (head_q),
    .tail_i                 (tail_q),
    .live_i                 (live),
    .tail_next_i            (tail_d),
    .retire_step_i          (retire_step),
    .decode_tail_i          (decode_tail),
    .ckpt_ftq_o             (ckpt_ftq),
    .ckpt_i                 (ckpt_read),
    .resolve_cut_o          (resolve_cut),
    .decode_cut_o           (decode_cut),
    .src_resolve_o          (src_resolve),
    .src_decode_o           (src_decode),
    .restart_take_o         (restart_take),
    .flush_back_o           (flush_back),
    .restart_tail_o         (restart_tail),
    .restart_next_o         (restart_next),
    .restart_pc_o           (restart_pc),
    .restart_noncanonical_o (restart_noncanonical),
    .override_rank_o        (override_rank),
    .override_pick_o        (override_pick),
    .override_any_o         (override_any),
    .override_tail_o        (override_tail),
    .bp_restart_valid_o     (bp_restart_valid_o),
    .bp_restart_o           (bp_restart_o),
    .fetch_flush_o          (fetch_flush_o),
    .flush_all_o            (flush_all_o),
    .restore_valid_o        (restore_valid_o),
    .restore_vstate_o       (restore_vstate_o),
    .restore_sp_delta_o     (restore_sp_delta_o),
    .restore_ftq_o          (restore_ftq_o),
    .context_o              (context_o),
    .fence_i_o              (fence_i_o),
    .sfence_valid_o         (sfence_valid_o),
    .sfence_o               (sfence_o),
    .vtype_return_valid_o   (vtype_return_valid_o),
    .vtype_return_tag_o     (vtype_return_tag_o),
    .vtype_return_o         (vtype_return_o),
    .decode_redirect_o      (decode_redirect_o),
    .backend_redirect_o     (backend_redirect_o)
  );

  // --------------------------------------------------------------------------
  // Corrections and cuts
  // --------------------------------------------------------------------------

  flu_ftq_cut u_cut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .head_i           (head_q),
    .live_i           (live),
    .fetch_flush_i    (fetch_flush_o),
    .legacy_flush_i   (legacy_flush_o),
    .lb_hold_i        (lb_hold),
    .redirect_fire_i  (redirect_fire),
    .redirect_i       (redirect_i),
    .resolve_i        (resolve_i),
    .dec_redirect_i   (dec_redirect_i),
    .resolve_cut_i    (resolve_cut),
    .decode_cut_i     (decode_cut),
    .src_resolve_i    (src_resolve),
    .src_decode_i     (src_decode),
    .decode_quiet_o   (decode_quiet),
    .update_i         (update_data),
    .update_take_o    (update_take),
    .branch_window_i  (branch_window),
    .cut_valid_o      (cut_valid),
    .cut_o            (cut),
    .resolve_return_o (resolve_return),
    .dec_cf_valid_i   (dec_cf_valid_i),
    .dec_cf_i         (dec_cf_i),
    .branch_take_o    (branch_take),
    .seq_ckpt_valid_i (seq_ckpt_valid_i),
    .seq_ckpt_ftq_i   (seq_ckpt_ftq_i),
    .seq_take_o       (seq_take),
    .untrain_valid_o  (untrain_valid)
  );

  // --------------------------------------------------------------------------
  // Allocation, tail and retire pointers
  // --------------------------------------------------------------------------

  logic      retire_take;
  ftq_ptr_t  override_rank_tail;

  flu_ftq_tail u_tail (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .started_i            (started_q),
    .alloc_space_i        (alloc_space),
    .head_i               (head_q),
    .retire_i             (retire_q),
    .tail_i               (tail_q),
    .retire_next_o        (retire_d),
    .tail_next_o          (tail_d),
    .redirect_valid_i     (redirect_valid_i),
    .resolve_valid_i      (resolve_valid_i),
    .resolve_kind_i       (resolve_i.kind),
    .dec_redirect_valid_i (dec_redirect_valid_i),
    .dec_redirect_ftq_i   (dec_redirect_i.ftq),
    .decode_quiet_i       (decode_quiet),
    .update_valid_i       (update_valid),
    .update_i             (update_data),
    .src_decode_i         (src_decode),
    .restart_take_i       (restart_take),
    .restart_tail_i       (restart_tail),
    .override_any_i       (override_any),
    .override_rank_i      (override_rank),
    .override_tail_i      (override_tail),
    .override_rank_tail_o (override_rank_tail),
    .decode_tail_o        (decode_tail),
    .bp_alloc_valid_i     (bp_alloc_valid_i),
    .bp_alloc_ready_o     (bp_alloc_ready_o),
    .alloc_fire_o         (alloc_fire),
    .retire_fire_i        (retire_fire),
    .retire_ftq_i         (retire_ftq_i),
    .retire_take_o        (retire_take),
    .retire_step_o        (retire_step)
  );

  assign bp_alloc_ftq_o = tail_q;

  // --------------------------------------------------------------------------
  // Training and freeing
  // --------------------------------------------------------------------------

  ftq_ptr_t head_step;

  flu_ftq_train u_train (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .head_i               (head_q),
    .retire_i             (retire_q),
    .src_decode_i         (src_decode),
    .decode_tail_i        (decode_tail),
    .override_pick_i      (override_pick),
    .override_tail_i      (override_tail),
    .override_pick_tail_i (override_rank_tail),
    .head_step_o          (head_step),
    .head_next_o          (head_d),
    .train_flags_i        (train_flags),
    .pick_o               (train_pick),
    .train_record_i       (train_record),
    .bp_train_valid_o     (bp_train_valid_o),
    .bp_train_o           (bp_train_o),
    .bp_train_ready_i     (bp_train_ready_i)
  );

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------

  flu_ftq_loop u_loop (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .head_i           (head_q),
    .tail_i           (tail_q),
    .restart_i        (restart_take),
    .lb_lock_valid_i  (lb_lock_valid_i),
    .lb_lock_ftq_i    (lb_lock_ftq_i),
    .lb_lock_vstate_i (lb_lock_vstate_i),
    .lb_lock_sp_delta_i(lb_lock_sp_delta_i),
    .lb_entry_valid_o (lb_entry_valid_o),
    .lb_entry_o       (lb_entry_o),
    .lb_entry_take_i  (lb_entry_take_i),
    .lb_exit_valid_i  (lb_exit_valid_i),
    .lb_exit_i        (lb_exit_i),
    .lb_active_i      (lb_active_i),
    .info_ptr_o       (loop_info_ptr),
    .info_i           (info[LoopPort+:LoopStream]),
    .fetch_busy_i     (fetch_req_valid_o),
    .hold_o           (lb_hold),
    .follow_o         (lb_follow),
    .base_o           (lb_base),
    .flushed_o        (lb_flushed_o),
    .lock_o           (lb_lock),
    .lock_ftq_o       (lb_lock_ftq),
    .exit_o           (lb_exit),
    .exit_ftq_o       (lb_exit_ftq),
    .restore_o        (lb_restore_o),
    .restore_vstate_o (lb_restore_vstate_o),
    .restore_sp_delta_o(lb_restore_sp_delta_o)
  );

  // --------------------------------------------------------------------------
  // Fetch and prefetch requests
  // --------------------------------------------------------------------------

  ftq_ptr_t  fetch_unsent;
  vaddr_t    fetch_pc;
  vaddr_t    prefetch_pc;
  ftq_mask_t hole;
  logic      translate;

  assign translate = (context_o.priv != PRIV_M) && (context_o.satp.mode != SATP_BARE);

  assign fetch_pc    = {info[FetchPort].window, parcel_t'(info[FetchPort].start), 1'b0};
  assign prefetch_pc = {info[PrefetchPort].window, parcel_t'(info[PrefetchPort].start), 1'b0};

  logic      fetch_allow;
  logic      fetch_withdraw;
  logic      fetch_resume;
  ftq_ptr_t  fetch_resume_ptr;
  logic      fetch_resume_carried;
  logic      fetch_resume_split;
  parcel_t   fetch_resume_parcel;
  ftq_ptr_t  path_next;

  flu_ftq_fetch u_fetch (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .translate_i            (translate),
    .allow_i                (fetch_allow),
    .withdraw_i             (fetch_withdraw),
    .resume_i               (fetch_resume),
    .resume_ptr_i           (fetch_resume_ptr),
    .resume_carried_i       (fetch_resume_carried),
    .resume_split_i         (fetch_resume_split),
    .resume_parcel_i        (fetch_resume_parcel),
    .follow_i               ((path_mode_o == PATH_UC) || lb_follow),
    .follow_ptr_i           (lb_follow ? lb_base : path_next),
    .lock_i                 (lb_lock_valid_i),
    .lock_ptr_i             (lb_lock_ftq_i),
    .head_i                 (head_q),
    .tail_i                 (tail_q),
    .restart_i              (restart_take),
    .restart_tail_i         (restart_tail),
    .restart_next_i         (restart_next),
    .cut_i                  (override_rank),
    .cut_tail_i             (override_tail),
    .restart_pc_i           (restart_pc),
    .restart_noncanonical_i (restart_noncanonical),
    .alloc_i                (alloc_fire[0]),
    .alloc_pc_i             (bp_alloc_i[0].pc),
    .alloc_write_i          (alloc_space),
    .alloc_valid_i          (alloc_fire),
    .alloc_window_i         (bp_alloc_i),
    .update_i               (update_data),
    .fetch_ptr_o            (fetch_ptr),
    .fetch_pc_i             (fetch_pc),
    .prefetch_ptr_o         (prefetch_ptr),
    .prefetch_pc_i          (prefetch_pc),
    .fetch_req_valid_o      (fetch_req_valid_o),
    .fetch_req_o            (fetch_req_o),
    .fetch_req_ready_i      (fetch_req_ready_i),
    .prefetch_valid_o       (prefetch_valid_o),
    .prefetch_pc_o          (prefetch_pc_o),
    .prefetch_ready_i       (prefetch_ready_i),
    .unsent_o               (fetch_unsent),
    .hole_o                 (hole)
  );

  // --------------------------------------------------------------------------
  // Delivery path
  // --------------------------------------------------------------------------

  // An entry past the non-canonical hole counts as a uop-cache miss, and a
  // non-canonical restart goes to the legacy path alone, so that both are
  // fetched and fault instead of hitting on their low 48 bits
  uc_lookup_resp_t uc_lookup_resp [UcLookupPorts];

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_hole_hint
    always_comb begin
      uc_lookup_resp[port]     = uc_lookup_resp_i[port];
      uc_lookup_resp[port].hit = uc_lookup_resp_i[port].hit && !hole[uc_lookup_resp_i[port].ftq.idx];
    end
  end

  flu_ftq_path u_path (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .context_i             (context_o),
    .head_i                (head_q),
    .tail_i                (tail_q),
    .alloc_valid_i         (alloc_fire),
    .alloc_i               (bp_alloc_i),
    .restart_i             (restart_take),
    .restart_tail_i        (restart_tail),
    .restart_pc_i          (restart_pc),
    .restart_suppress_i    (redirect_fire && (redirect_i.kind == RDR_FUSE_SUPPRESS)),
    .restart_back_i        (flush_back && !restart_noncanonical),
    .restart_decode_i      (src_decode),
    .restart_step_i        (redirect_fire ? redirect_i.single_step : context_o.single_step),
    .cut_i                 (override_any),
    .cut_tail_i            (override_rank_tail),
    .info_ptr_o            (path_info_ptr),
    .info_i                (path_info),
    .fetch_ptr_i           (fetch_ptr),
    .fetch_info_i          (info[FetchPort]),
    .fetch_allow_o         (fetch_allow),
    .fetch_withdraw_o      (fetch_withdraw),
    .resume_valid_o        (fetch_resume),
    .resume_ptr_o          (fetch_resume_ptr),
    .resume_carried_o      (fetch_resume_carried),
    .resume_split_o        (fetch_resume_split),
    .resume_parcel_o       (fetch_resume_parcel),
    .fetch_sent_i          (fetch_req_valid_o && fetch_req_ready_i),
    .fetch_sent_redirect_i (fetch_req_o.redirect),
    .fetch_sent_carried_i  (fetch_req_o.carried),
    .lookup_valid_o        (uc_lookup_valid_o),
    .lookup_o              (uc_lookup_o),
    .lookup_resp_valid_i   (uc_lookup_resp_valid_i),
    .lookup_resp_i         (uc_lookup_resp),
    .record_live_i         (uc_record_live_i),
    .req_valid_o           (uc_req_valid_o),
    .req_o                 (uc_req_o),
    .req_take_i            (uc_req_take_i),
    .uc_flush_valid_o      (uc_flush_valid_o),
    .uc_flush_from_o       (uc_flush_from_o),
    .merge_vstate_i        (merge_vstate_i),
    .merge_carry_i         (merge_carry_i),
    .uc_pass_valid_i       (uc_pass_valid_i),
    .uc_pass_next_i        (uc_pass_next_i),
    .uc_fail_valid_i       (uc_fail_valid_i),
    .uc_fail_ftq_i         (uc_fail_ftq_i),
    .uc_fail_carried_i     (uc_fail_carried_i),
    .trim_done_i           (trim_done_i),
    .trim_pass_i           (trim_pass_i),
    .trim_split_i          (trim_split_i),
    .trim_split_parcel_i   (trim_split_parcel_i),
    .legacy_last_valid_i   (legacy_last_valid_i),
    .legacy_last_ftq_i     (legacy_last_ftq_i),
    .legacy_last_end_i     (legacy_last_end_i),
    .carry_out_valid_i     (carry_out_valid_i),
    .carry_out_ftq_i       (carry_out_ftq_i),
    .lb_hold_i             (lb_hold),
    .lb_lock_i             (lb_lock),
    .lb_lock_ftq_i         (lb_lock_ftq),
    .lb_exit_i             (lb_exit),
    .lb_exit_ftq_i         (lb_exit_ftq),
    .lb_exit_vstate_i      (lb_restore_vstate_o),
    .mode_o                (path_mode_o),
    .uc_next_o             (path_next),
    .uc_base_o             (uc_base_o),
    .legacy_base_o         (legacy_base_o),
    .trim_active_o         (trim_active_o),
    .carry_in_o            (carry_in_o),
    .uc_source_o           (uc_source_o),
    .trim_ftq_o            (trim_ftq_o),
    .pair_taken_o          (pair_taken_o),
    .hint_hit_o            (hint_hit_o),
    .suppress_valid_o      (suppress_valid_o),
    .suppress_ftq_o        (suppress_ftq_o),
    .legacy_flush_o        (legacy_flush_o),
    .legacy_restore_o      (legacy_restore_o),
    .legacy_vstate_o       (legacy_vstate_o),
    .uc_drop_o             (uc_drop_o),
    .uc_drop_all_o         (uc_drop_all_o),
    .path_switch_o         (path_switch_o),
    .uop_cache_miss_o      (uop_cache_miss_o)
  );

  assign path_head_o = head_q;

  // The uop cache is flushed in the restart cycle itself, so that it can
  // take the request for the restart target in the next cycle
  assign restart_now_o    = restart_take;
  assign flush_back_now_o = flush_back;

  // Entries are delivered up to the latest of the legacy fetch pointer, the
  // next uop-cache request and, while the loop buffer holds the paths, its
  // next replayed entry. A replay base outside the queue is left over from an
  // earlier lock.
  ftq_ptr_t path_limit;
  ftq_ptr_t deliver_limit;
  logic     replay_counts;

  assign path_limit    = ftq_before(fetch_unsent, path_next, head_q) ? path_next : fetch_unsent;
  assign replay_counts = lb_hold && !ftq_before(tail_q, lb_base, head_q);
  assign deliver_limit = (replay_counts && ftq_before(path_limit, lb_base, head_q)) ? lb_base :
                                                                                      path_limit;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      head_q    <= '0;
      retire_q  <= '0;
      tail_q    <= '0;
    end else begin
      started_q <= started_q || redirect_fire;
      head_q    <= head_d;
      retire_q  <= retire_d;
      tail_q    <= tail_d;
    end
  end

  // Fields the queue does not use
  logic unused_fields;

  assign unused_fields = ^{refetch_ptr_i.wrap};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Pointer order
  `FLU_ASSERT(RetireInQueue_A, ftq_distance(head_q, retire_q) <= used)
  `FLU_ASSERT(UsedInDepth_A, used <= ftq_count_t'(FtqDepth))
  `FLU_ASSERT(AllocRoom_A, bp_alloc_ready_o |-> (used <= ftq_count_t'(AllocLimit)))

  // Back-end contract
  `FLU_ASSERT(StartedBeforeBackEnd_A, (resolve_fire || retire_fire) |-> started_q)
  `FLU_ASSERT(ResolveInQueue_A,
              (resolve_fire && (resolve_i.kind == RES_MISPREDICT) && !redirect_fire)
              |-> ftq_in_range(resolve_i.ftq, head_q, tail_q))
  `FLU_ASSERT(HeadClamp_A,
              head_d == ((restart_take || override_any) && ftq_before(tail_d, head_step, head_q)
                         ? tail_d : head_step))
  `FLU_ASSERT(ResolveNotRetired_A,
              src_resolve |-> !ftq_before(resolve_i.ftq, retire_step, head_q))
  `FLU_ASSERT(RetireAllocated_A,
              retire_fire
              |-> (ftq_in_range(retire_ftq_i, retire_q, tail_q)
                   && ftq_before(retire_ftq_i, deliver_limit, head_q)))
  // An entry that holds only the first half of the redirecting instruction
  // has no uop, so the back end cannot name it before that instruction
  `FLU_ASSERT(RedirectAfterRetire_A,
              (redirect_fire && redirect_i.ftq_valid && started_q)
              |-> ((ftq_distance(head_q, redirect_i.ftq) <= ftq_distance(head_q, retire_step))
                   || ((redirect_i.offset == '1) &&
                       (redirect_i.ftq == ftq_inc(retire_step, (FtqIdxWidth + 1)'(1))))
                   || (ftq_distance(head_q, redirect_i.ftq) > ftq_count_t'(FtqDepth))))

  // Handshakes
  `FLU_ASSERT(RestartWithFetch_A,
              bp_restart_valid_o
              |-> (fetch_req_valid_o && fetch_req_o.redirect
                   && (fetch_req_o.ftq == bp_restart_o.next_ftq)
                   && (fetch_req_o.pc == bp_restart_o.pc)))

  `FLU_ASSERT_KNOWN(RedirectValidKnown_A, redirect_valid_i)
  `FLU_ASSERT_KNOWN(ResolveValidKnown_A, resolve_valid_i)
  `FLU_ASSERT_KNOWN(RetireValidKnown_A, retire_valid_i)
  `FLU_ASSERT_KNOWN(AllocValidKnown_A, bp_alloc_valid_i)
  `FLU_ASSERT(AllocContiguous_A,
              ((bp_alloc_valid_i + PredWindows'(1)) & bp_alloc_valid_i) == '0)

  `FLU_COVER(QueueFull_C, used == ftq_count_t'(FtqDepth))
  `FLU_COVER(RedirectWithRetire_C, redirect_fire && retire_take)

endmodule

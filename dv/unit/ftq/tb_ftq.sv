// ============================================================================
// tb_ftq.sv
// Fetch target queue unit testbench with queue model
// ============================================================================

module tb_ftq;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Cycles        = 20000;
  localparam int DrainCycles   = 400;
  localparam int Watchdog      = Cycles + 4000;
  localparam int StallLimit    = 6;
  localparam int SeqMask       = 127;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit   trace;

  always #5 clk = !clk;

  logic                    resolve_valid;
  logic                    resolve_ready;
  resolve_t                resolve;
  logic                    retire_valid;
  logic                    retire_ready;
  ftq_ptr_t                retire_ftq;
  logic                    redirect_valid;
  logic                    redirect_ready;
  redirect_t               redirect;

  logic [PredWindows-1:0]  alloc_valid;
  bp_window_t              alloc          [PredWindows];
  logic                    alloc_ready;
  ftq_ptr_t                alloc_ftq;
  logic                    bp1_valid;
  bp_update_t              bp1;
  logic [PredWindows-1:0]  bp2_valid;
  bp_update_t              bp2            [PredWindows];
  logic                    restart_valid;
  bp_restart_t             restart;
  logic                    train_valid;
  bp_train_t               train;
  logic                    train_ready;

  logic                    fetch_valid;
  fetch_req_t              fetch;
  logic                    fetch_ready;
  logic                    prefetch_valid;
  vaddr_t                  prefetch_pc;
  logic                    prefetch_ready;
  fetch_flush_t            fetch_flush;
  logic                    flush_all;
  context_t                context_out;

  // Uop-cache side. No uop-cache model answers the path choice here, so in
  // the random run the cache is switched off in every cycle with a back-end
  // flush, every restart runs on the legacy path alone, and the path state
  // is checked to stay there. The directed cases at the end drive the take
  // and the failed check themselves.
  cfg_t                                       path_cfg;
  logic [flu_uop_cache_pkg::UcLookupPorts-1:0] uc_lookup_valid;
  flu_uop_cache_pkg::uc_lookup_t              uc_lookup [flu_uop_cache_pkg::UcLookupPorts];
  logic [flu_uop_cache_pkg::UcLookupPorts-1:0] uc_lookup_resp_valid;
  flu_uop_cache_pkg::uc_lookup_resp_t         uc_lookup_resp [flu_uop_cache_pkg::UcLookupPorts];
  logic [flu_uop_cache_pkg::UcReqPorts-1:0]    uc_req_valid;
  flu_uop_cache_pkg::uc_req_t                 uc_req [flu_uop_cache_pkg::UcReqPorts];
  logic [flu_uop_cache_pkg::UcReqCountWidth-1:0] uc_req_take;
  flu_ftq_pkg::path_mode_e                    path_mode;
  logic                                       legacy_flush;
  ftq_ptr_t                                   trim_ftq;
  ftq_ptr_t                                   aux_info_ptr [flu_ftq_pkg::AuxInfoPorts];
  logic                                       uc_on;
  logic                                       uc_fail_valid;
  ftq_ptr_t                                   uc_fail_ftq;

  always_comb begin
    path_cfg               = '0;
    path_cfg.uop_cache_off = !uc_on;
    uc_lookup_resp_valid   = '0;
    uc_lookup_resp         = '{default: '0};
    aux_info_ptr           = '{default: '0};
  end

  // Loop-buffer side, driven only by the directed lock case at the end
  bit                                          directed;
  logic                                        lb_lock_valid;
  ftq_ptr_t                                    lb_lock_ftq;
  logic [flu_uop_queue_pkg::LoopStream-1:0]    lb_entry_valid;
  logic [1:0]                                  lb_take;
  logic                                        lb_exit_valid;
  flu_uop_queue_pkg::lb_exit_t                 lb_exit;
  logic                                        lb_active;

  always @(posedge clk) begin
    if (rst_n && !directed &&
        ((path_mode != flu_ftq_pkg::PATH_LEGACY) || (uc_req_valid != '0) || legacy_flush)) begin
      fail("uop-cache path left the legacy path in the random run");
    end
  end
  logic                    fence_i;
  logic                    sfence_valid;
  sfence_t                 sfence;

  ftq_ptr_t                align_ptr      [FetchBufWindows];
  ftq_info_t               align_info     [FetchBufWindows];
  ftq_ptr_t                out_ptr        [RenameWidth];
  ftq_info_t               out_info       [RenameWidth];

  logic                    dec_redirect_valid;
  dec_redirect_t           dec_redirect;
  logic [DecodeWidth-1:0]  dec_cf_valid;
  dec_cf_t                 dec_cf         [DecodeWidth];

  logic                    seq_valid;
  ftq_ptr_t                seq_ftq;
  vstate_t                 seq_vstate;
  sp_delta_t               seq_sp_delta;
  logic                    restore_valid;
  vstate_t                 restore_vstate;
  sp_delta_t               restore_sp_delta;
  logic                    vtype_valid;
  vset_tag_t               vtype_tag;
  vtype_t                  vtype;
  ftq_ptr_t                refetch_ptr;
  vstate_t                 refetch_vstate;
  sp_delta_t               refetch_sp_delta;

  logic                    decode_redirect_event;
  logic                    backend_redirect_event;
  logic                    uop_cache_miss;

  flu_ftq u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .resolve_valid_i      (resolve_valid),
    .resolve_ready_o      (resolve_ready),
    .resolve_i            (resolve),
    .retire_valid_i       (retire_valid),
    .retire_ready_o       (retire_ready),
    .retire_ftq_i         (retire_ftq),
    .redirect_valid_i     (redirect_valid),
    .redirect_ready_o     (redirect_ready),
    .redirect_i           (redirect),
    .bp_alloc_valid_i     (alloc_valid),
    .bp_alloc_i           (alloc),
    .bp_alloc_ready_o     (alloc_ready),
    .bp_alloc_ftq_o       (alloc_ftq),
    .bp1_update_valid_i   (bp1_valid),
    .bp1_update_i         (bp1),
    .bp2_update_valid_i   (bp2_valid),
    .bp2_update_i         (bp2),
    .bp_restart_valid_o   (restart_valid),
    .bp_restart_o         (restart),
    .bp_train_valid_o     (train_valid),
    .bp_train_o           (train),
    .bp_train_ready_i     (train_ready),
    .fetch_req_valid_o    (fetch_valid),
    .fetch_req_o          (fetch),
    .fetch_req_ready_i    (fetch_ready),
    .prefetch_valid_o     (prefetch_valid),
    .prefetch_pc_o        (prefetch_pc),
    .prefetch_ready_i     (prefetch_ready),
    .fetch_flush_o        (fetch_flush),
    .flush_all_o          (flush_all),
    .context_o            (context_out),
    .fence_i_o            (fence_i),
    .sfence_valid_o       (sfence_valid),
    .sfence_o             (sfence),
    .align_info_ptr_i     (align_ptr),
    .align_info_o         (align_info),
    .out_info_ptr_i       (out_ptr),
    .out_info_o           (out_info),
    .dec_redirect_valid_i (dec_redirect_valid),
    .dec_redirect_i       (dec_redirect),
    .dec_cf_valid_i       (dec_cf_valid),
    .dec_cf_i             (dec_cf),
    .seq_ckpt_valid_i     (seq_valid),
    .seq_ckpt_ftq_i       (seq_ftq),
    .seq_ckpt_vstate_i    (seq_vstate),
    .seq_ckpt_sp_delta_i  (seq_sp_delta),
    .restore_valid_o      (restore_valid),
    .restore_vstate_o     (restore_vstate),
    .restore_sp_delta_o   (restore_sp_delta),
    .vtype_return_valid_o (vtype_valid),
    .vtype_return_tag_o   (vtype_tag),
    .vtype_return_o       (vtype),
    .refetch_ptr_i        (refetch_ptr),
    .refetch_vstate_o     (refetch_vstate),
    .refetch_sp_delta_o   (refetch_sp_delta),
    .cfg_i                (path_cfg),
    .uc_lookup_valid_o    (uc_lookup_valid),
    .uc_lookup_o          (uc_lookup),
    .uc_lookup_resp_valid_i(uc_lookup_resp_valid),
    .uc_lookup_resp_i     (uc_lookup_resp),
    .uc_record_live_i     ('1),
    .uc_req_valid_o       (uc_req_valid),
    .uc_req_o             (uc_req),
    .uc_req_take_i        (uc_req_take),
    .uc_flush_valid_o     (),
    .uc_flush_from_o      (),
    .merge_vstate_i       ('0),
    .merge_carry_i        (1'b0),
    .uc_pass_valid_i      (1'b0),
    .uc_pass_next_i       ('0),
    .uc_fail_valid_i      (uc_fail_valid),
    .uc_fail_ftq_i        (uc_fail_ftq),
    .uc_fail_carried_i    (1'b0),
    .trim_done_i          (1'b0),
    .trim_pass_i          (1'b0),
    .trim_split_i         (1'b0),
    .trim_split_parcel_i  ('0),
    .legacy_last_valid_i  (1'b0),
    .legacy_last_ftq_i    ('0),
    .legacy_last_end_i    ('0),
    .carry_out_valid_i    (1'b0),
    .carry_out_ftq_i      ('0),
    .restart_now_o        (),
    .flush_back_now_o     (),
    .path_mode_o          (path_mode),
    .path_head_o          (),
    .uc_base_o            (),
    .legacy_base_o        (),
    .trim_active_o        (),
    .trim_ftq_o           (trim_ftq),
    .pair_taken_o         (),
    .hint_hit_o           (),
    .suppress_valid_o     (),
    .suppress_ftq_o       (),
    .legacy_flush_o       (legacy_flush),
    .legacy_restore_o     (),
    .legacy_vstate_o      (),
    .uc_drop_o            (),
    .uc_drop_all_o        (),
    .lb_lock_valid_i      (lb_lock_valid),
    .lb_lock_ftq_i        (lb_lock_ftq),
    .lb_lock_vstate_i     ('0),
    .lb_lock_sp_delta_i   ('0),
    .lb_entry_valid_o     (lb_entry_valid),
    .lb_entry_o           (),
    .lb_entry_take_i      (lb_take),
    .lb_exit_valid_i      (lb_exit_valid),
    .lb_exit_i            (lb_exit),
    .lb_active_i          (lb_active),
    .lb_restore_o         (),
    .lb_restore_sp_delta_o(),
    .lb_restore_vstate_o  (),
    .lb_flushed_o         (),
    .aux_info_ptr_i       (aux_info_ptr),
    .aux_info_o           (),
    .path_switch_o        (),
    .uop_cache_miss_o     (uop_cache_miss),
    .decode_redirect_o    (decode_redirect_event),
    .backend_redirect_o   (backend_redirect_event)
  );

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  int errors = 0;
  int cycle  = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic ftq_ptr_t ptr_of(int seq);
    return ftq_ptr_t'(seq & SeqMask);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Sign-extension rules of the privileged spec, written out by mode
  function automatic bit expect_noncanonical(logic [63:0] target, priv_e priv, satp_mode_e mode);
    logic [63:0] extended;
    if ((priv == PRIV_M) || (mode == SATP_BARE)) begin
      return target[63:48] != 16'h0;
    end
    if (mode == SATP_SV39) begin
      extended = {{25{target[38]}}, target[38:0]};
    end else begin
      extended = {{16{target[47]}}, target[47:0]};
    end
    return extended != target;
  endfunction

  // First address past the non-canonical hole that sequential fetch reaches
  // from below: 2^47 under Sv39 and Sv48, 2^48 (0 in 48 bits) without
  // translation
  function automatic logic [47:0] hole_start(context_t fetch_context);
    if ((fetch_context.priv == PRIV_M) || (fetch_context.satp.mode == SATP_BARE)) begin
      return 48'h0;
    end
    return 48'h8000_0000_0000;
  endfunction

  // --------------------------------------------------------------------------
  // Queue model
  // --------------------------------------------------------------------------

  typedef struct {
    logic [47:0]   pc;
    int            end_parcel;
    bit            taken;
    logic [2:0]    cf;
    logic [47:0]   target;
    bit            final_end;
    bit            ckpt_written;
    bp_ckpt_t      ckpt;
    bp_meta_t      meta;
    logic [15:0]   mask;
    bit            mispredict;
    int            mis_parcel;
    bit            need_train;
    bit            seq_written;
    vstate_t       vstate;
    sp_delta_t     sp_delta;
    bit            restart_entry;
    bit            restart_noncanonical;
    int            alloc_cycle;
  } entry_t;

  typedef enum int {
    SRC_NONE,
    SRC_REDIRECT,
    SRC_RESOLVE,
    SRC_DECODE,
    SRC_BP2,
    SRC_BP1
  } source_e;

  // Registered outputs expected in the next cycle
  typedef struct {
    bit            flush_all;
    bit            flush_valid;
    bit            flush_whole;
    int            flush_from;
    bit            restart_valid;
    logic [47:0]   restart_pc;
    int            restart_next;
    bit            restart_ckpt_known;
    bp_ckpt_t      restart_ckpt;
    bit            restart_apply;
    logic [2:0]    restart_cf;
    bit            restart_taken;
    logic [47:0]   restart_return;
    bit            restart_stale;
    bit            restart_noncanonical;
    bit            restore_valid;
    vstate_t       restore_vstate;
    sp_delta_t     restore_sp_delta;
    bit            fence_i;
    bit            sfence_valid;
    sfence_t       sfence;
    bit            vtype_valid;
    vset_tag_t     vtype_tag;
    vtype_t        vtype;
    bit            decode_event;
    bit            backend_event;
  } expect_t;

  entry_t    entries [128];
  bit        m_active;
  bit        m_started;
  int        m_head;
  int        m_retire;
  int        m_tail;
  int        m_fetch_next;
  bit        m_bypass;
  int        m_bypass_seq;
  bit        m_pick_valid;
  int        m_pick_seq;
  bit        m_train_valid;
  entry_t    m_train;
  int        m_train_seq;
  context_t  m_context;
  expect_t   m_expect;
  int        m_restart_seq;
  bit        m_restart_noncanonical;

  int        fetch_stall;
  int        train_stall;

  function automatic int seq_of(ftq_ptr_t ptr);
    return m_head + ((int'(ptr) - m_head) & SeqMask);
  endfunction

  function automatic bit live_seq(int seq);
    return (seq >= m_head) && (seq < m_tail);
  endfunction

  function automatic bit live_ptr(ftq_ptr_t ptr);
    return live_seq(seq_of(ptr));
  endfunction

  // An entry is fetched as non-canonical when it is a restart target that
  // is, or when it follows a not-taken entry that ends its window and its PC
  // is the first address past the hole
  function automatic bit expect_hole(int seq);
    entry_t e;
    entry_t previous;
    e        = entries[seq & SeqMask];
    previous = entries[(seq - 1) & SeqMask];
    if (e.restart_entry) begin
      return e.restart_noncanonical;
    end
    return !previous.taken && (previous.end_parcel == 15) && (e.pc == hole_start(m_context));
  endfunction

  task automatic model_reset();
    m_active      = 1'b0;
    m_started     = 1'b0;
    m_head        = 0;
    m_retire      = 0;
    m_tail        = 0;
    m_fetch_next  = 0;
    m_bypass      = 1'b0;
    m_bypass_seq  = 0;
    m_pick_valid  = 1'b0;
    m_pick_seq    = 0;
    m_train_valid = 1'b0;
    m_train_seq   = 0;
    m_context     = '{priv: PRIV_M, satp: '0, single_step: 1'b0};
    m_expect      = '{default: '0};
    m_restart_seq = -1;
    m_restart_noncanonical = 1'b0;
    fetch_stall   = 0;
    train_stall   = 0;
  endtask

  // --------------------------------------------------------------------------
  // Coverage counts
  // --------------------------------------------------------------------------

  int cov_redirect_resolve;
  int cov_redirect_retire;
  int cov_stale_resolve;
  int cov_queue_full;
  int cov_triple_alloc;
  int cov_bp2_override;
  int cov_bp1_override;
  int cov_decode_redirect;
  int cov_decode_ignored;
  int cov_reset_mid;
  int cov_redirect_first;
  int cov_noncanonical;
  int cov_vtype;
  int cov_trained;
  int cov_fetches;
  int cov_resolve;
  int cov_bypass_full;
  int cov_untrained;
  int cov_decode_dropped;
  int cov_resolve_decode;
  int cov_decode_bp;
  int cov_bp2_bp1;
  int cov_override_youngest;
  int cov_hole_fetch;
  int cov_hole_bypass;
  int cov_hole_override;
  int cov_hole_decode;
  int cov_vtype_redirect;

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------

  typedef struct {
    int          seq;
    bp_window_t  window;
  } pending_t;

  bit          bpu_active;
  logic [47:0] bpu_pc;
  pending_t    bpu_stage1 [$];
  pending_t    bpu_stage2 [$];
  pending_t    bpu_alloc [$];
  bit          bpu_override_driven;
  logic [47:0] bpu_override_pc;
  int          bpu_override_seq;

  int          phase_retire;
  int          phase_flush;
  int          phase_train_ready;
  bit          phase_uc;
  bit          first_after_reset;
  int          reset_at;
  bit          reset_done;
  bit          stale_driven;

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------

  function automatic logic [47:0] random_pc();
    logic [47:0] pc;
    pc        = '0;
    pc[16:5]  = 12'($urandom_range(4095, 0));
    pc[4:1]   = 4'($urandom_range(15, 0));
    pc[47:20] = chance(20) ? 28'hFFFFFFF : 28'h0000100;
    // A few windows below the top of either half, so that sequential fetch
    // runs into the non-canonical hole
    if (chance(12)) begin
      pc[46:8] = '1;
      pc[47]   = chance(50);
    end
    return pc;
  endfunction

  function automatic logic [63:0] random_target();
    logic [47:0] pc;
    pc = random_pc();
    if (chance(8)) begin
      return {16'hBEEF, pc};
    end
    if (chance(10)) begin
      return {16'h0, pc};
    end
    return {{16{pc[47]}}, pc};
  endfunction

  function automatic bp_window_t make_window(logic [47:0] pc);
    bp_window_t window;
    int         start;
    start          = int'(pc[4:1]);
    window.pc      = pc;
    window.taken   = chance(30);
    window.cf      = window.taken ? cf_type_e'($urandom_range(6, 1))
                                  : (chance(20) ? CF_BRANCH : CF_NONE);
    window.end_parcel = window.taken ? parcel_t'($urandom_range(15, start)) : parcel_t'(15);
    window.target  = window.taken ? random_pc() : {pc[47:5] + 43'd1, 5'd0};
    return window;
  endfunction

  function automatic bp_ckpt_t random_ckpt();
    bp_ckpt_t ckpt;
    ckpt.ghist   = {$urandom(), $urandom()};
    ckpt.ras_ptr = RasPtrWidth'($urandom());
    ckpt.ras_top = 48'({$urandom(), $urandom()});
    return ckpt;
  endfunction

  // Youngest entry that has been sent to fetch and is not retired
  function automatic int fetched_limit();
    return (m_fetch_next < m_tail) ? m_fetch_next : m_tail;
  endfunction

  function automatic int pick_final(int low, int high);
    int candidates [$];
    for (int seq = low; seq < high; seq++) begin
      if (entries[seq & SeqMask].final_end) begin
        candidates.push_back(seq);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  task automatic drive_idle();
    resolve_valid      = 1'b0;
    retire_valid       = 1'b0;
    redirect_valid     = 1'b0;
    alloc_valid        = '0;
    bp1_valid          = 1'b0;
    bp2_valid          = '0;
    dec_redirect_valid = 1'b0;
    dec_cf_valid       = '0;
    seq_valid          = 1'b0;
  endtask

  task automatic drive_redirect(int retire_seq);
    redirect_valid               = 1'b1;
    redirect                     = '0;
    redirect.kind                = redirect_kind_e'($urandom_range(6, 0));
    redirect.target              = random_target();
    redirect.priv                = chance(50) ? PRIV_S : (chance(50) ? PRIV_U : PRIV_M);
    redirect.satp.mode           = chance(40) ? SATP_SV39 : (chance(50) ? SATP_SV48 : SATP_BARE);
    redirect.satp.asid           = asid_t'($urandom());
    redirect.satp.ppn            = PpnWidth'({$urandom(), $urandom()});
    // More single-step in phases with the uop cache on, where it gates the
    // miss event
    redirect.single_step         = chance(phase_uc ? 30 : 10);
    redirect.sfence_addr_valid   = chance(50);
    redirect.sfence_addr         = {$urandom(), $urandom()};
    redirect.sfence_asid_valid   = chance(50);
    redirect.sfence_asid         = asid_t'($urandom());
    redirect.vstate              = vstate_t'($urandom());
    redirect.sp_delta            = sp_delta_t'($urandom());
    redirect.offset              = offset_t'($urandom_range(15, 0));
    // Traps and refetches name the oldest instruction not retired, the other
    // kinds the youngest retired one, whose entry may have retired with it
    if (m_started && chance(70)) begin
      if ((redirect.kind inside {RDR_XRET, RDR_FENCE_I, RDR_SFENCE_VMA, RDR_CSR_REFETCH})
          && (retire_seq > 0) && chance(60)) begin
        redirect.ftq_valid = 1'b1;
        redirect.ftq       = ptr_of(retire_seq - 1);
      end else if (retire_seq < m_tail) begin
        redirect.ftq_valid = 1'b1;
        redirect.ftq       = ptr_of(retire_seq);
      end
    end
  endtask

  task automatic drive_resolve(int seq);
    resolve_valid     = 1'b1;
    resolve           = '0;
    resolve.kind      = RES_MISPREDICT;
    resolve.ftq       = ptr_of(seq);
    resolve.offset    = offset_t'($urandom_range(16, 0) - 1);
    resolve.len32     = (resolve.offset < 0) || ((resolve.offset < 15) && chance(50));
    resolve.cf        = cf_type_e'($urandom_range(6, 1));
    resolve.taken     = chance(60);
    resolve.target    = random_target();
    resolve.vstate    = vstate_t'($urandom());
    resolve.sp_delta  = sp_delta_t'($urandom());
  endtask

  // Predictor restart, allocations and corrections
  task automatic drive_bpu();
    logic [47:0] pc;
    int          count;
    int          pick;
    int          edge_pick;

    if (restart_valid) begin
      bpu_active = 1'b1;
      bpu_pc     = restart.pc;
      bpu_stage1.delete();
      bpu_stage2.delete();
    end

    bpu_alloc.delete();
    bpu_override_driven = 1'b0;
    if (!bpu_active) begin
      return;
    end

    count = chance(60) ? 3 : $urandom_range(2, 0);
    pc    = bpu_pc;
    // The window below the hole often ends a group, so that the entry past
    // it is the first of the next one
    if ((&pc[46:5]) && chance(50)) begin
      count = 1;
    end
    for (int k = 0; k < PredWindows; k++) begin
      alloc[k] = make_window(pc);
      if (k < count) begin
        pending_t item;
        item.seq    = -1;
        item.window = alloc[k];
        bpu_alloc.push_back(item);
      end
      pc = alloc[k].taken ? alloc[k].target : {pc[47:5] + 43'd1, 5'd0};
    end
    alloc_valid = PredWindows'((1 << count) - 1);

    // Final content of the entries allocated two cycles ago
    for (int k = 0; k < bpu_stage2.size(); k++) begin
      bp2_valid[k]     = 1'b1;
      bp2[k].ftq       = ptr_of(bpu_stage2[k].seq);
      bp2[k].window    = bpu_stage2[k].window;
      bp2[k].overrides = 1'b0;
      bp2[k].ckpt      = random_ckpt();
      bp2[k].meta      = {$urandom(), $urandom()};
      if (!bp2[k].window.taken && chance(10)) begin
        bp2[k].window.cf = CF_BRANCH;
      end
    end
    // A taken window below the hole is often found false
    edge_pick = -1;
    for (int k = 0; k < bpu_stage2.size(); k++) begin
      if ((&bpu_stage2[k].window.pc[46:5]) && bpu_stage2[k].window.taken) edge_pick = k;
    end
    if ((bpu_stage2.size() > 0) && (chance(8) || ((edge_pick >= 0) && chance(50)))) begin
      pick = ((edge_pick >= 0) && chance(80)) ? edge_pick : $urandom_range(bpu_stage2.size() - 1, 0);
      bp2[pick].overrides         = 1'b1;
      bp2[pick].window.taken      = 1'b1;
      bp2[pick].window.cf         = CF_JUMP;
      bp2[pick].window.end_parcel = parcel_t'($urandom_range(15, int'(bp2[pick].window.pc[4:1])));
      bp2[pick].window.target     = random_pc();
      // A taken end found false, so that the entry falls through
      if (bpu_stage2[pick].window.taken && chance(30)) begin
        bp2[pick].window.taken      = 1'b0;
        bp2[pick].window.cf         = CF_NONE;
        bp2[pick].window.end_parcel = parcel_t'(15);
        bp2[pick].window.target     = {bp2[pick].window.pc[47:5] + 43'd1, 5'd0};
      end
      bpu_override_driven         = 1'b1;
      bpu_override_pc             = bp2[pick].window.target;
      bpu_override_seq            = bpu_stage2[pick].seq;
    end

    // One main-BTB correction of an entry allocated last cycle
    if ((bpu_stage1.size() > 0) && chance(25)) begin
      pick = $urandom_range(bpu_stage1.size() - 1, 0);
      bp1_valid      = 1'b1;
      bp1.ftq        = ptr_of(bpu_stage1[pick].seq);
      bp1.window     = bpu_stage1[pick].window;
      bp1.overrides  = 1'b0;
      bp1.ckpt       = random_ckpt();
      bp1.meta       = {$urandom(), $urandom()};
      // A BP1 override beside a BP2 one loses, since it names a younger entry
      if (chance(bpu_override_driven ? 50 : 35)) begin
        bp1.overrides         = 1'b1;
        bp1.window.taken      = 1'b1;
        bp1.window.cf         = CF_CALL;
        bp1.window.end_parcel = parcel_t'($urandom_range(15, int'(bp1.window.pc[4:1])));
        bp1.window.target     = random_pc();
        if (!bpu_override_driven) begin
          bpu_override_driven = 1'b1;
          bpu_override_pc     = bp1.window.target;
          bpu_override_seq    = bpu_stage1[pick].seq;
        end
      end
    end
  endtask

  task automatic drive_decode();
    int low;
    int high;
    int seq;

    low  = (m_retire > m_head) ? m_retire : m_head;
    high = fetched_limit();

    for (int k = 0; k < DecodeWidth; k++) begin
      if ((high > low) && chance(25)) begin
        dec_cf_valid[k]       = 1'b1;
        dec_cf[k].ftq         = ptr_of($urandom_range(high - 1, low));
        dec_cf[k].end_parcel  = parcel_t'($urandom());
        dec_cf[k].cf          = cf_type_e'($urandom_range(6, 1));
      end
    end

    if (chance(phase_flush)) begin
      seq = pick_final(low, high);
      if (seq >= 0) begin
        dec_redirect_valid          = 1'b1;
        dec_redirect.kind           = dec_redirect_kind_e'($urandom_range(2, 0));
        dec_redirect.ftq            = ptr_of(seq);
        dec_redirect.offset         = offset_t'($urandom_range(15, 0));
        dec_redirect.end_parcel     = parcel_t'($urandom());
        dec_redirect.taken          = chance(70);
        dec_redirect.cf             = cf_type_e'($urandom_range(6, 0));
        dec_redirect.target         = random_pc();
        dec_redirect.return_addr    = random_pc();
        dec_redirect.stale_start    = chance(20);
        // A fall-through to the first address past the hole
        if (chance(10)) begin
          dec_redirect.taken  = 1'b0;
          dec_redirect.target = hole_start(m_context);
        end
      end
    end

    // A redirect from an instruction of an entry that an override has just
    // dropped, which decode can still hold in that cycle
    if (!dec_redirect_valid && chance(phase_flush)) begin
      dec_redirect_valid       = 1'b1;
      dec_redirect             = '0;
      dec_redirect.ftq         = ptr_of(m_tail + $urandom_range(2, 0));
      dec_redirect.end_parcel  = parcel_t'($urandom());
      dec_redirect.taken       = 1'b1;
      dec_redirect.cf          = CF_JUMP;
      dec_redirect.target      = random_pc();
      dec_redirect.return_addr = random_pc();
    end

    if ((m_tail > m_head) && chance(30)) begin
      seq_valid    = 1'b1;
      seq_ftq      = ptr_of($urandom_range(m_tail - 1, m_head));
      seq_vstate   = vstate_t'($urandom());
      seq_sp_delta = sp_delta_t'($urandom());
    end
  endtask

  // Back end retire, resolution and redirect
  task automatic drive_backend();
    int retire_seq;
    int high;
    int seq;

    retire_seq = m_retire;
    high       = fetched_limit();

    if ((high > m_retire) && chance(phase_retire)) begin
      seq          = $urandom_range((high - 1 < m_retire + 3) ? high - 1 : m_retire + 3, m_retire);
      retire_valid = 1'b1;
      retire_ftq   = ptr_of(seq);
      retire_seq   = seq + 1;
    end

    if (!m_started || chance(phase_flush / 3)) begin
      drive_redirect(retire_seq);
    end

    if (m_started && chance(phase_flush)) begin
      seq = pick_final(retire_seq, high);
      if (seq >= 0) begin
        drive_resolve(seq);
      end
    end else if (m_started && (m_tail > m_retire) && (chance(3) || (redirect_valid && chance(20)))) begin
      resolve_valid          = 1'b1;
      resolve                = '0;
      resolve.kind           = RES_VTYPE;
      resolve.ftq            = ptr_of($urandom_range(m_tail - 1, m_retire));
      resolve.vstate         = vstate_t'($urandom());
    end

    // A resolution for entries that the last flush dropped breaks the
    // protocol. Its assertion is off for that cycle to show that it is ignored.
    if (flush_all && !resolve_valid && chance(30)) begin
      drive_resolve(m_tail + $urandom_range(3, 0));
      $assertoff(0, tb_ftq.u_dut.ResolveInQueue_A);
      stale_driven = 1'b1;
    end
  endtask

  task automatic drive_reads();
    for (int port = 0; port < FetchBufWindows + RenameWidth; port++) begin
      ftq_ptr_t ptr;
      if ((m_tail > m_head) && chance(80)) begin
        ptr = ptr_of($urandom_range(m_tail - 1, m_head));
      end else begin
        ptr = ptr_of($urandom_range(m_retire + FtqDepth - 1, m_tail));
      end
      if (port < FetchBufWindows) begin
        align_ptr[port] = ptr;
      end else begin
        out_ptr[port-FetchBufWindows] = ptr;
      end
    end
    refetch_ptr = (m_tail > m_head) ? ptr_of($urandom_range(m_tail - 1, m_head)) : '0;
  endtask

  always @(negedge clk) begin
    if (!directed) drive_cycle();
  end

  task automatic drive_cycle();
    // Held transfers keep their values until taken
    automatic bit hold_redirect = redirect_valid && !redirect_ready;
    automatic bit hold_resolve  = resolve_valid && !resolve_ready;
    automatic bit hold_retire   = retire_valid && !retire_ready;

    if (stale_driven) begin
      $asserton(0, tb_ftq.u_dut.ResolveInQueue_A);
      stale_driven = 1'b0;
    end

    if (!hold_redirect) redirect_valid = 1'b0;
    if (!hold_resolve) resolve_valid = 1'b0;
    if (!hold_retire) retire_valid = 1'b0;
    alloc_valid        = '0;
    bp1_valid          = 1'b0;
    bp2_valid          = '0;
    dec_redirect_valid = 1'b0;
    dec_cf_valid       = '0;
    seq_valid          = 1'b0;

    fetch_ready    = chance(70);
    prefetch_ready = chance(50);
    train_ready    = chance(phase_train_ready);

    if (!rst_n) begin
      // Inputs toggle during reset and no port may take them
      redirect_valid = chance(50);
      resolve_valid  = chance(50);
      retire_valid   = chance(50);
    end else if (first_after_reset) begin
      first_after_reset = 1'b0;
      resolve_valid     = 1'b0;
      retire_valid      = 1'b0;
      drive_redirect(m_retire);
      cov_redirect_first++;
    end else if (cycle < Cycles) begin
      drive_bpu();
      drive_decode();
      if (!hold_redirect && !hold_resolve && !hold_retire) begin
        drive_backend();
      end
    end else begin
      if (fetched_limit() > m_retire) begin
        retire_valid = 1'b1;
        retire_ftq   = ptr_of(fetched_limit() - 1);
      end
      train_ready = 1'b1;
    end
    drive_reads();

    // A back-end restart that sees the uop cache on runs both paths, which
    // this testbench does not serve
    uc_on = phase_uc && !redirect_valid && !(resolve_valid && (resolve.kind == RES_MISPREDICT));
  endtask

  // --------------------------------------------------------------------------
  // Checks of the cycle, before the edge applies it
  // --------------------------------------------------------------------------

  task automatic check_info(ftq_ptr_t ptr, ftq_info_t info, string port);
    int     seq;
    entry_t e;
    seq = seq_of(ptr);
    if (!live_seq(seq)) begin
      if (info.final_end !== 1'b0) fail($sformatf("%s: final_end set for free entry %0d", port, seq));
      return;
    end
    e = entries[seq & SeqMask];
    if (info.final_end !== e.final_end) begin
      fail($sformatf("%s: final_end of %0d is %b, model %b", port, seq, info.final_end, e.final_end));
    end
    if (info.window !== e.pc[47:5]) fail($sformatf("%s: window of %0d", port, seq));
    if (info.start !== offset_t'(e.pc[4:1])) fail($sformatf("%s: start of %0d", port, seq));
    if (info.end_parcel !== parcel_t'(e.end_parcel)) fail($sformatf("%s: end of %0d", port, seq));
    if (info.taken !== e.taken) fail($sformatf("%s: taken of %0d", port, seq));
    if (info.cf !== e.cf) fail($sformatf("%s: cf of %0d", port, seq));
    if (info.target !== e.target) fail($sformatf("%s: target of %0d", port, seq));
  endtask

  task automatic check_outputs(bit alloc_expected);
    // Readiness
    if ((resolve_ready !== m_active) || (retire_ready !== m_active) || (redirect_ready !== m_active)) begin
      fail("input ready differs from the reset state");
    end
    if (alloc_ready !== alloc_expected) fail($sformatf("bp_alloc_ready %b, model %b", alloc_ready, alloc_expected));
    if (m_started && (alloc_ftq !== ptr_of(m_tail))) fail("bp_alloc_ftq is not the tail");

    // Registered flush outputs
    if (flush_all !== m_expect.flush_all) fail("flush_all");
    if (fetch_flush.valid !== m_expect.flush_valid) fail("fetch_flush.valid");
    if (m_expect.flush_valid && (fetch_flush.all !== m_expect.flush_whole)) fail("fetch_flush.all");
    if (m_expect.flush_valid && !m_expect.flush_whole && (fetch_flush.from !== ptr_of(m_expect.flush_from))) begin
      fail("fetch_flush.from");
    end
    if (decode_redirect_event !== m_expect.decode_event) fail("decode_redirect event");
    if (backend_redirect_event !== m_expect.backend_event) fail("backend_redirect event");

    if (restart_valid !== m_expect.restart_valid) fail("bp_restart_valid");
    if (m_expect.restart_valid) begin
      if (restart.pc !== m_expect.restart_pc) fail("bp_restart.pc");
      if (restart.next_ftq !== ptr_of(m_expect.restart_next)) fail("bp_restart.next_ftq");
      if (m_expect.restart_ckpt_known && (restart.ckpt !== m_expect.restart_ckpt)) fail("bp_restart.ckpt");
      if (restart.apply !== m_expect.restart_apply) fail("bp_restart.apply");
      if (restart.stale_start !== m_expect.restart_stale) fail("bp_restart.stale_start");
      if (m_expect.restart_apply) begin
        if (restart.cf !== m_expect.restart_cf) fail("bp_restart.cf");
        if (restart.taken !== m_expect.restart_taken) fail("bp_restart.taken");
        if (restart.return_addr !== m_expect.restart_return) fail("bp_restart.return_addr");
      end
      // Bypass request in the same cycle
      if (!(fetch_valid === 1'b1 && fetch.redirect === 1'b1 && fetch.pc === m_expect.restart_pc
            && fetch.ftq === ptr_of(m_expect.restart_next)
            && fetch.noncanonical === m_expect.restart_noncanonical)) begin
        fail("fetch request does not carry the restart");
      end
    end

    if (restore_valid !== m_expect.restore_valid) fail("restore_valid");
    if (m_expect.restore_valid && ((restore_vstate !== m_expect.restore_vstate)
                                   || (restore_sp_delta !== m_expect.restore_sp_delta))) begin
      fail("restore state");
    end
    if (context_out !== m_context) fail("context");
    if (fence_i !== m_expect.fence_i) fail("fence_i");
    if (sfence_valid !== m_expect.sfence_valid) fail("sfence_valid");
    if (m_expect.sfence_valid && (sfence !== m_expect.sfence)) fail("sfence fields");
    if (vtype_valid !== m_expect.vtype_valid) fail("vtype_return_valid");
    if (m_expect.vtype_valid && ((vtype_tag !== m_expect.vtype_tag) || (vtype !== m_expect.vtype))) begin
      fail("vtype return fields");
    end

    // A request in the cycle after its allocation was loaded from the
    // allocation itself
    if (fetch_valid && !m_bypass && live_seq(m_fetch_next) && (fetch.ftq === ptr_of(m_fetch_next))
        && (entries[m_fetch_next & SeqMask].alloc_cycle == cycle - 1) && expect_hole(m_fetch_next)
        && !entries[m_fetch_next & SeqMask].restart_entry) begin
      cov_hole_bypass++;
    end

    // Fetch order
    if (fetch_valid && fetch_ready) begin
      cov_fetches++;
      if (fetch.carried !== 1'b0) fail("carried set on a fetch request");
      if (m_bypass) begin
        if (!(fetch.redirect && (fetch.ftq === ptr_of(m_bypass_seq)))) fail("restart request expected first");
        m_fetch_next = m_bypass_seq + 1;
        m_bypass     = 1'b0;
      end else if (fetch.redirect !== 1'b0) begin
        fail("redirect flag on an ordinary request");
      end else if (!live_seq(m_fetch_next) || (fetch.ftq !== ptr_of(m_fetch_next))) begin
        fail($sformatf("fetch of %0d out of order, model %0d", seq_of(fetch.ftq), m_fetch_next));
      end else begin
        if (fetch.pc !== entries[m_fetch_next & SeqMask].pc) fail("fetch pc");
        if (fetch.noncanonical !== expect_hole(m_fetch_next)) begin
          fail($sformatf("noncanonical of the request for %0d is %b", m_fetch_next, fetch.noncanonical));
        end
        if (expect_hole(m_fetch_next) && !entries[m_fetch_next & SeqMask].restart_entry) cov_hole_fetch++;
        m_fetch_next++;
      end
    end

    if ((m_bypass || live_seq(m_fetch_next)) && fetch_ready && !(fetch_valid && fetch_ready)) begin
      fetch_stall++;
      if (fetch_stall > StallLimit) fail("fetch stalls with entries waiting");
    end else begin
      fetch_stall = 0;
    end

    // Prefetch names an entry start PC
    if (prefetch_valid && prefetch_ready) begin
      bit found;
      found = 1'b0;
      for (int slot = 0; slot <= SeqMask; slot++) begin
        if (entries[slot].pc === prefetch_pc) found = 1'b1;
      end
      if (!found) fail("prefetch of a pc never allocated");

      // An entry past the hole is never prefetched
      found = 1'b0;
      for (int seq = m_head; seq < m_tail; seq++) begin
        if ((entries[seq & SeqMask].pc === prefetch_pc) && !expect_hole(seq)) found = 1'b1;
      end
      for (int seq = m_head; seq < m_tail; seq++) begin
        if ((entries[seq & SeqMask].pc === prefetch_pc) && expect_hole(seq) && !found) begin
          fail($sformatf("prefetch of entry %0d past the hole", seq));
        end
      end
    end

    // Training
    if (train_valid && train_ready) begin
      cov_trained++;
      if (!m_train_valid) begin
        fail("unexpected training record");
      end else begin
        if (train.pc !== m_train.pc) fail("train pc");
        if (train.end_parcel !== parcel_t'(m_train.end_parcel)) fail("train end");
        if (train.taken !== m_train.taken) fail("train taken");
        if (train.cf !== m_train.cf) fail("train cf");
        if (train.target !== m_train.target) fail("train target");
        if (train.branch_mask !== m_train.mask) fail("train branch mask");
        if (train.mispredict !== m_train.mispredict) fail("train mispredict");
        if (m_train.mispredict && (train.mispredict_parcel !== parcel_t'(m_train.mis_parcel))) begin
          fail("train mispredict parcel");
        end
        if (m_train.ckpt_written && ((train.ghist !== m_train.ckpt.ghist) || (train.meta !== m_train.meta))) begin
          fail("train history or meta");
        end
      end
    end
    if (train_valid !== m_train_valid) fail("bp_train_valid");

    // Read ports
    for (int port = 0; port < FetchBufWindows; port++) begin
      check_info(align_ptr[port], align_info[port], "align_info");
    end
    for (int port = 0; port < RenameWidth; port++) begin
      check_info(out_ptr[port], out_info[port], "out_info");
    end
    if (live_ptr(refetch_ptr) && entries[seq_of(refetch_ptr) & SeqMask].seq_written) begin
      if ((refetch_vstate !== entries[seq_of(refetch_ptr) & SeqMask].vstate)
          || (refetch_sp_delta !== entries[seq_of(refetch_ptr) & SeqMask].sp_delta)) begin
        fail("refetch state");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Model step
  // --------------------------------------------------------------------------

  task automatic apply_update(bp_update_t update, bit is_final);
    int seq;
    seq = seq_of(update.ftq);
    entries[seq & SeqMask].end_parcel   = int'(update.window.end_parcel);
    entries[seq & SeqMask].taken        = update.window.taken;
    entries[seq & SeqMask].cf           = update.window.cf;
    entries[seq & SeqMask].target       = update.window.target;
    entries[seq & SeqMask].ckpt         = update.ckpt;
    entries[seq & SeqMask].meta         = update.meta;
    entries[seq & SeqMask].ckpt_written = 1'b1;
    entries[seq & SeqMask].final_end   |= is_final;
    entries[seq & SeqMask].need_train  |= update.window.taken || (update.window.cf != CF_NONE);
  endtask

  task automatic model_step();
    bit          quiet;
    bit          redirect_fire;
    bit          resolve_fire;
    bit          retire_fire;
    bit          block;
    bit          alloc_expected;
    source_e     source;
    int          cut_seq;
    int          retire_step;
    int          new_tail;
    int          update_limit;
    int          first;
    bit          train_free;
    bit          pick_wanted;
    bit          pick_free;
    entry_t      start_state [128];
    bit          res_live;
    bit          dec_live;
    entry_t      snapshot [128];
    expect_t     next;
    int          end_parcel;
    int          start;

    m_active      = 1'b1;
    quiet         = m_expect.flush_valid && m_expect.flush_whole;
    redirect_fire = redirect_valid && m_active;
    resolve_fire  = resolve_valid && m_active;
    retire_fire   = retire_valid && m_active;

    block = redirect_valid || (resolve_valid && (resolve.kind == RES_MISPREDICT))
            || (dec_redirect_valid && !quiet) || (bp1_valid && bp1.overrides);
    for (int k = 0; k < PredWindows; k++) begin
      block |= bp2_valid[k] && bp2[k].overrides;
    end
    alloc_expected = m_active && m_started && ((m_tail - m_head) <= FtqDepth - PredWindows) && !block;

    check_outputs(alloc_expected);

    snapshot    = entries;
    start_state = entries;
    next     = '{default: '0};


    // Flush source by priority
    source  = SRC_NONE;
    cut_seq = m_tail;
    res_live = resolve_fire && (resolve.kind == RES_MISPREDICT) && live_ptr(resolve.ftq);
    dec_live = dec_redirect_valid && !quiet && live_ptr(dec_redirect.ftq);
    if (bp1_valid && bp1.overrides && live_ptr(bp1.ftq)) begin
      source  = SRC_BP1;
      cut_seq = seq_of(bp1.ftq);
    end
    for (int k = PredWindows - 1; k >= 0; k--) begin
      if (bp2_valid[k] && bp2[k].overrides && live_ptr(bp2[k].ftq)) begin
        source  = SRC_BP2;
        cut_seq = seq_of(bp2[k].ftq);
      end
    end
    if (dec_live) begin
      source  = SRC_DECODE;
      cut_seq = seq_of(dec_redirect.ftq);
    end
    if (res_live) begin
      source  = SRC_RESOLVE;
      cut_seq = seq_of(resolve.ftq);
    end
    if (redirect_fire) begin
      source = SRC_REDIRECT;
    end

    if (dec_redirect_valid && quiet) cov_decode_ignored++;
    if (res_live && dec_live) cov_resolve_decode++;
    if (dec_live && ((bp1_valid && bp1.overrides) || (bp2_valid != '0))) cov_decode_bp++;
    if ((bp1_valid && bp1.overrides && live_ptr(bp1.ftq)) && (source == SRC_BP2)) cov_bp2_bp1++;
    if (dec_redirect_valid && !quiet && !live_ptr(dec_redirect.ftq)) cov_decode_dropped++;
    if (resolve_fire && (resolve.kind == RES_MISPREDICT) && !res_live && !redirect_fire) cov_stale_resolve++;

    // Trap, fence.i and sfence.vma entries are not trained
    if (redirect_fire && redirect.ftq_valid && live_ptr(redirect.ftq)
        && (redirect.kind inside {RDR_TRAP, RDR_FENCE_I, RDR_SFENCE_VMA})) begin
      if (seq_of(redirect.ftq) < m_retire) cov_untrained++;
      snapshot[seq_of(redirect.ftq) & SeqMask].need_train = 1'b0;
      entries[seq_of(redirect.ftq) & SeqMask].need_train  = 1'b0;
    end
    if (redirect_fire && resolve_fire && (resolve.kind == RES_MISPREDICT)) cov_redirect_resolve++;
    if (res_live && !redirect_fire) cov_resolve++;
    if (source == SRC_BP2) cov_bp2_override++;
    if ((source == SRC_BP2) || (source == SRC_BP1)) begin
      for (int k = 0; k < PredWindows; k++) begin
        if (bp2_valid[k] && bp2[k].overrides && (seq_of(bp2[k].ftq) == cut_seq) && !bp2[k].window.taken
            && ({bp2[k].window.pc[47:5] + 43'd1, 5'd0} == hole_start(m_context))) begin
          cov_hole_override++;
        end
      end
    end
    if (source == SRC_BP1) cov_bp1_override++;
    if (source == SRC_DECODE) cov_decode_redirect++;

    // Retire
    retire_step = m_retire;
    if (retire_fire) begin
      int seq;
      seq = seq_of(retire_ftq);
      if ((seq >= m_retire) && (seq < m_tail)) begin
        retire_step = seq + 1;
        if (redirect_fire) cov_redirect_retire++;
      end
    end

    // New tail
    unique case (source)
      SRC_NONE:     new_tail = m_tail;
      SRC_REDIRECT: new_tail = retire_step;
      default:      new_tail = cut_seq + 1;
    endcase

    // Corrections below the cut
    unique case (source)
      SRC_NONE:                 update_limit = m_tail;
      SRC_REDIRECT:             update_limit = -1;
      SRC_RESOLVE, SRC_DECODE:  update_limit = cut_seq;
      default:                  update_limit = cut_seq + 1;
    endcase
    if (bp1_valid && live_ptr(bp1.ftq) && (seq_of(bp1.ftq) < update_limit)) begin
      apply_update(bp1, 1'b0);
    end
    for (int k = 0; k < PredWindows; k++) begin
      if (bp2_valid[k] && live_ptr(bp2[k].ftq) && (seq_of(bp2[k].ftq) < update_limit)) begin
        apply_update(bp2[k], 1'b1);
      end
    end

    // Decode and sequencer writes
    for (int k = 0; k < DecodeWidth; k++) begin
      if (dec_cf_valid[k] && !quiet && (source != SRC_REDIRECT) && live_ptr(dec_cf[k].ftq)) begin
        entries[seq_of(dec_cf[k].ftq) & SeqMask].mask[dec_cf[k].end_parcel] = 1'b1;
        entries[seq_of(dec_cf[k].ftq) & SeqMask].need_train = 1'b1;
      end
    end
    if (seq_valid && live_ptr(seq_ftq)) begin
      entries[seq_of(seq_ftq) & SeqMask].vstate      = seq_vstate;
      entries[seq_of(seq_ftq) & SeqMask].sp_delta    = seq_sp_delta;
      entries[seq_of(seq_ftq) & SeqMask].seq_written = 1'b1;
    end

    // Cut of the redirecting entry
    if (source == SRC_RESOLVE) begin
      start = int'(resolve.offset);
      if (start < 0) begin
        end_parcel = 0;
      end else begin
        end_parcel = start + int'(resolve.len32);
      end
      entries[cut_seq & SeqMask].end_parcel = end_parcel;
      entries[cut_seq & SeqMask].taken      = resolve.taken;
      entries[cut_seq & SeqMask].cf         = resolve.cf;
      entries[cut_seq & SeqMask].target     = resolve.target[47:0];
      entries[cut_seq & SeqMask].mispredict = 1'b1;
      entries[cut_seq & SeqMask].mis_parcel = end_parcel;
      entries[cut_seq & SeqMask].final_end  = 1'b1;
      entries[cut_seq & SeqMask].need_train = 1'b1;
      next.restart_return = {snapshot[cut_seq & SeqMask].pc[47:5], 5'd0} + {42'd0, 6'(2 * end_parcel + 2)};
    end
    if (source == SRC_DECODE) begin
      entries[cut_seq & SeqMask].end_parcel = int'(dec_redirect.end_parcel);
      entries[cut_seq & SeqMask].taken      = dec_redirect.taken;
      entries[cut_seq & SeqMask].cf         = dec_redirect.cf;
      entries[cut_seq & SeqMask].target     = dec_redirect.target;
      entries[cut_seq & SeqMask].final_end  = 1'b1;
      entries[cut_seq & SeqMask].need_train = 1'b1;
      next.restart_return = dec_redirect.return_addr;
    end

    // Allocation
    if ((source == SRC_NONE) && alloc_expected) begin
      int count;
      count = 0;
      for (int k = 0; k < PredWindows; k++) begin
        if (alloc_valid[k]) begin
          entry_t e;
          e            = '{default: '0};
          e.pc         = alloc[k].pc;
          e.end_parcel = int'(alloc[k].end_parcel);
          e.taken      = alloc[k].taken;
          e.cf         = alloc[k].cf;
          e.target     = alloc[k].target;
          e.need_train = alloc[k].taken || (alloc[k].cf != CF_NONE);
          e.alloc_cycle = cycle;
          if ((m_tail + k) == m_restart_seq) begin
            e.restart_entry        = 1'b1;
            e.restart_noncanonical = m_restart_noncanonical;
          end
          entries[(m_tail + k) & SeqMask] = e;
          count++;
        end
      end
      if (count == PredWindows) cov_triple_alloc++;
      new_tail = m_tail + count;
    end

    // Registered outputs of the next cycle
    next.flush_all     = (source == SRC_REDIRECT) || (source == SRC_RESOLVE);
    next.flush_valid   = (source != SRC_NONE) && !(((source == SRC_BP1) || (source == SRC_BP2))
                                                   && (new_tail == m_tail));
    if (((source == SRC_BP1) || (source == SRC_BP2)) && (new_tail == m_tail)) cov_override_youngest++;
    next.flush_whole   = (source == SRC_REDIRECT) || (source == SRC_RESOLVE) || (source == SRC_DECODE);
    next.flush_from    = new_tail;
    next.decode_event  = (source == SRC_DECODE);
    next.backend_event = next.flush_all;
    next.restart_valid = next.flush_whole;
    next.restart_next  = new_tail;
    next.restart_apply = (source == SRC_RESOLVE) || (source == SRC_DECODE);
    next.restore_valid = next.flush_all;
    if (source == SRC_REDIRECT) begin
      int named;
      named                     = redirect.ftq_valid ? seq_of(redirect.ftq) : m_tail - 1;
      next.restart_pc           = redirect.target[47:0];
      next.restart_noncanonical = expect_noncanonical(redirect.target, redirect.priv, redirect.satp.mode);
      next.restore_vstate       = redirect.vstate;
      next.restore_sp_delta     = redirect.sp_delta;
      if (live_seq(named)) begin
        next.restart_ckpt_known = snapshot[named & SeqMask].ckpt_written;
        next.restart_ckpt       = snapshot[named & SeqMask].ckpt;
      end else begin
        next.restart_ckpt_known = 1'b1;
        next.restart_ckpt       = '0;
      end
      if (expect_noncanonical(redirect.target, redirect.priv, redirect.satp.mode)) cov_noncanonical++;
    end else if (source == SRC_RESOLVE) begin
      next.restart_pc           = resolve.target[47:0];
      next.restart_noncanonical = expect_noncanonical(resolve.target, m_context.priv, m_context.satp.mode);
      next.restore_vstate       = resolve.vstate;
      next.restore_sp_delta     = resolve.sp_delta;
      next.restart_cf           = resolve.cf;
      next.restart_taken        = resolve.taken;
      next.restart_ckpt_known   = snapshot[cut_seq & SeqMask].ckpt_written;
      next.restart_ckpt         = snapshot[cut_seq & SeqMask].ckpt;
    end else if (source == SRC_DECODE) begin
      next.restart_pc           = dec_redirect.target;
      next.restart_noncanonical = !dec_redirect.taken && (dec_redirect.target == hole_start(m_context));
      if (next.restart_noncanonical) cov_hole_decode++;
      next.restart_cf           = dec_redirect.cf;
      next.restart_taken        = dec_redirect.taken;
      next.restart_stale        = dec_redirect.stale_start;
      next.restart_ckpt_known   = snapshot[cut_seq & SeqMask].ckpt_written;
      next.restart_ckpt         = snapshot[cut_seq & SeqMask].ckpt;
    end
    next.fence_i      = redirect_fire && (redirect.kind == RDR_FENCE_I);
    next.sfence_valid = redirect_fire && (redirect.kind == RDR_SFENCE_VMA);
    next.sfence       = '{
      addr_valid: redirect.sfence_addr_valid,
      addr:       redirect.sfence_addr[47:0],
      asid_valid: redirect.sfence_asid_valid,
      asid:       redirect.sfence_asid
    };
    next.vtype_valid  = resolve_fire && (resolve.kind == RES_VTYPE);
    next.vtype_tag    = resolve.vstate.tag;
    next.vtype        = resolve.vstate.vtype;
    if (next.vtype_valid) cov_vtype++;
    if (next.vtype_valid && redirect_fire) cov_vtype_redirect++;

    if (redirect_fire) begin
      m_context = '{priv: redirect.priv, satp: redirect.satp, single_step: redirect.single_step};
      m_started = 1'b1;
    end

    // Training pick and record read, on the state before the edge. The
    // oldest retired entry to train is picked in one cycle, stays at the
    // head, and its record is read in the next cycle. A trap in the pick
    // cycle that names it makes the read cycle free it untrained.
    train_free  = !m_train_valid || train_ready;
    pick_wanted = m_pick_valid && start_state[m_pick_seq & SeqMask].need_train;
    pick_free   = !m_pick_valid || train_free || !pick_wanted;
    if (train_free) m_train_valid = 1'b0;
    if (m_pick_valid && pick_wanted && train_free) begin
      m_train       = start_state[m_pick_seq & SeqMask];
      m_train_seq   = m_pick_seq;
      m_train_valid = 1'b1;
    end
    first = -1;
    for (int seq = m_head; seq < m_retire; seq++) begin
      if ((first < 0) && start_state[seq & SeqMask].need_train
          && !(m_pick_valid && (seq == m_pick_seq))) begin
        first = seq;
      end
    end
    if (!pick_free) begin
      m_pick_valid = 1'b1;
    end else if (first >= 0) begin
      m_pick_valid = 1'b1;
      m_pick_seq   = first;
      m_head       = first;
    end else begin
      m_pick_valid = 1'b0;
      m_head       = m_retire;
    end

    // Pointers
    if (source != SRC_NONE) begin
      if (m_fetch_next > new_tail) m_fetch_next = new_tail;
    end
    if (next.flush_whole) begin
      m_bypass     = 1'b1;
      m_bypass_seq = new_tail;
      m_restart_seq          = new_tail;
      m_restart_noncanonical = next.restart_noncanonical;
      if ((new_tail - m_head) >= FtqDepth) cov_bypass_full++;
    end
    m_tail   = new_tail;
    m_retire = (retire_step > m_tail) ? m_tail : retire_step;
    if (m_head > m_tail) m_head = m_tail;
    if ((m_tail - m_head) == FtqDepth) cov_queue_full++;

    if (trace) begin
      $display("%0d: source %s cut %0d head %0d retire %0d tail %0d fetch %0d bypass %b alloc %b/%b bp1 %b bp2 %b",
               cycle, source.name(), cut_seq, m_head, m_retire, m_tail, m_fetch_next, m_bypass,
               alloc_valid, alloc_expected, bp1_valid, bp2_valid);
    end

    m_expect = next;
    m_active = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Uop-cache miss event
  // --------------------------------------------------------------------------

  // Each legacy fetch request counts its entry once, with lookups on, which
  // means the uop cache enabled and single-step off in the context of the
  // last trap-and-redirect before the request's cycle. A request that reads
  // the last parcel of an entry again for a carried resume is not counted.
  // The requests taken while both paths run count only when both paths end
  // with the legacy path going on, which here is a failed target, and not
  // when the legacy path is flushed. The line gives one count a cycle, and a
  // count that finds the line taken waits for the next free cycle. The
  // directed cases set paths_both and both_target from their own sequence.
  bit        paths_both;
  ftq_ptr_t  both_target;
  int        both_sent;
  int        miss_owed;
  bit        miss_expected;
  bit        miss_single_step;
  int        miss_pulses;

  int        cov_miss_pulse;
  int        cov_miss_uc_off;
  int        cov_miss_flush_off;
  int        cov_miss_step_off;
  int        cov_miss_restart;

  always @(posedge clk) begin
    bit lookups_on;
    bit request_taken;
    bit target_failed;
    int due;

    if (!rst_n) begin
      miss_expected    = 1'b0;
      miss_single_step = 1'b0;
      miss_owed        = 0;
      both_sent        = 0;
      paths_both       = 1'b0;
    end else begin
      if (uop_cache_miss !== miss_expected) begin
        fail($sformatf("uop_cache_miss %b, expected %b", uop_cache_miss, miss_expected));
      end
      if (uop_cache_miss === 1'b1) begin
        miss_pulses++;
        if (!directed) cov_miss_pulse++;
      end

      lookups_on    = uc_on && !miss_single_step;
      request_taken = fetch_valid && fetch_ready;
      if (paths_both && request_taken) both_sent++;
      target_failed = paths_both && uc_fail_valid && (uc_fail_ftq == both_target);

      due = 0;
      if (lookups_on && request_taken && !paths_both && !fetch.carried) due++;
      if (lookups_on && target_failed) due += both_sent;
      if (paths_both && uc_fail_valid) both_sent = 0;
      miss_expected = (due + miss_owed) > 0;
      miss_owed     = miss_expected ? due + miss_owed - 1 : 0;

      if (!directed && request_taken) begin
        if (!uc_on && phase_uc) cov_miss_flush_off++;
        else if (!uc_on) cov_miss_uc_off++;
        else if (miss_single_step) cov_miss_step_off++;
        else if (fetch.redirect) cov_miss_restart++;
      end
      if (redirect_valid && redirect_ready) begin
        miss_single_step = redirect.single_step;
        both_sent        = 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Predictor bookkeeping after the edge
  // --------------------------------------------------------------------------

  task automatic bpu_step(int alloc_base, bit alloc_taken, source_e source_unused);
    if (alloc_taken) begin
      for (int k = 0; k < bpu_alloc.size(); k++) begin
        bpu_alloc[k].seq = alloc_base + k;
      end
      bpu_pc = bpu_alloc[$].window.taken ? bpu_alloc[$].window.target
                                         : {bpu_alloc[$].window.pc[47:5] + 43'd1, 5'd0};
    end else begin
      bpu_alloc.delete();
    end

    if (bpu_override_driven) begin
      // Drop what the override cut, restart at its target
      while ((bpu_stage2.size() > 0) && (bpu_stage2[$].seq > bpu_override_seq)) void'(bpu_stage2.pop_back());
      while ((bpu_stage1.size() > 0) && (bpu_stage1[$].seq > bpu_override_seq)) void'(bpu_stage1.pop_back());
      bpu_alloc.delete();
      bpu_pc = bpu_override_pc;
    end

    bpu_stage2 = bpu_stage1;
    bpu_stage1 = bpu_alloc;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if ((resolve_ready !== 1'b0) || (retire_ready !== 1'b0) || (redirect_ready !== 1'b0)) begin
        fail("input ready high in reset");
      end
      model_reset();
      bpu_active = 1'b0;
      bpu_stage1.delete();
      bpu_stage2.delete();
      bpu_alloc.delete();
    end else if (!directed) begin
      int  base;
      bit  taken;
      base  = m_tail;
      taken = m_started && (alloc_valid != '0) && alloc_ready;
      model_step();
      bpu_step(base, taken, SRC_NONE);
    end
    cycle++;
  end


  // --------------------------------------------------------------------------
  // Directed loop-buffer lock
  // --------------------------------------------------------------------------

  // The loop buffer locks at the entry of a fetch request that the I-cache
  // holds. The lock must withdraw the request, and the replayed entries are
  // then taken, retired and freed while the legacy path waits. The retire of
  // a replayed entry must pass the queue's assertions, and fetch must resume
  // at the exit entry.
  task automatic directed_loop_lock();
    logic [47:0] pc;
    ftq_ptr_t    first;
    ftq_ptr_t    lock_at;
    int          waited;

    @(negedge clk);
    directed = 1'b1;
    drive_idle();
    fetch_ready    = 1'b0;
    prefetch_ready = 1'b0;
    train_ready    = 1'b1;
    uc_on          = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Start with a trap-and-redirect that names no entry
    redirect_valid   = 1'b1;
    redirect         = '0;
    redirect.kind    = RDR_TRAP;
    redirect.target  = 64'h0000_0000_8000_0000;
    redirect.priv    = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    if (!restart_valid) fail("directed lock: no restart after the first redirect");
    first = restart.next_ftq;

    // Eight sequential windows, the first four of them fetched
    pc = 48'h8000_0000;
    for (int k = 0; k < 8; k++) begin
      alloc_valid          = '0;
      alloc_valid[0]       = 1'b1;
      alloc[0]             = '0;
      alloc[0].pc          = pc;
      alloc[0].end_parcel  = parcel_t'(Parcels - 1);
      alloc[0].target      = {pc[47:5] + 43'd1, 5'd0};
      fetch_ready          = (k < 4);
      pc                   = {pc[47:5] + 43'd1, 5'd0};
      @(negedge clk);
      if (!alloc_ready) fail("directed lock: allocation refused");
    end
    alloc_valid = '0;
    fetch_ready = 1'b0;
    repeat (2) @(negedge clk);
    if (!fetch_valid) fail("directed lock: no fetch request held");
    lock_at = fetch.ftq;
    if (flu_ftq_pkg::ftq_distance(first, lock_at) < flu_ftq_pkg::ftq_count_t'(3)) begin
      fail($sformatf("directed lock: request held at entry %0d", lock_at.idx));
    end

    // Lock at the held request's entry
    lb_lock_valid = 1'b1;
    lb_lock_ftq   = lock_at;
    lb_active     = 1'b1;
    @(negedge clk);
    lb_lock_valid = 1'b0;
    if (fetch_valid) fail("directed lock: the lock left the held fetch request in place");

    // Take and retire the three replayed entries, then let them train and free
    waited = 0;
    while ((lb_entry_valid != '1) && (waited < 20)) begin
      @(negedge clk);
      waited++;
    end
    lb_take = 2'd3;
    @(negedge clk);
    lb_take      = '0;
    retire_valid = 1'b1;
    retire_ftq   = ftq_inc(lock_at, 2);
    @(negedge clk);
    retire_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (fetch_valid) fail("directed lock: fetch request sent during the replay");

    // The exit resumes the legacy path at the first entry not replayed
    lb_exit_valid = 1'b1;
    lb_exit       = '0;
    lb_exit.ftq   = ftq_inc(lock_at, 3);
    @(negedge clk);
    lb_exit_valid = 1'b0;
    lb_active     = 1'b0;
    fetch_ready   = 1'b1;
    waited        = 0;
    while (!fetch_valid && (waited < 10)) begin
      @(negedge clk);
      waited++;
    end
    if (!fetch_valid || (fetch.ftq != ftq_inc(lock_at, 3))) begin
      fail($sformatf("directed lock: fetch resumed at %0d, expected %0d", fetch.ftq.idx,
                     ftq_inc(lock_at, 3).idx));
    end
    $display("directed lock: locked at entry %0d with its fetch request held, retired entry %0d from the replay, resumed at entry %0d",
             lock_at.idx, ftq_inc(lock_at, 2).idx, fetch.ftq.idx);
    @(negedge clk);
    drive_idle();
  endtask

  // The loop buffer locks at the entry of a decode restart in the cycle that
  // shows the restart request, and the I-cache refuses the request in that
  // cycle. The request must stay and be taken once, with redirect set, and
  // the request after the exit must be an ordinary one.
  task automatic directed_lock_at_restart();
    logic [47:0] pc;
    ftq_ptr_t    first;
    ftq_ptr_t    lock_at;
    int          restarts;
    int          waited;

    @(negedge clk);
    drive_idle();
    fetch_ready    = 1'b0;
    prefetch_ready = 1'b0;
    uc_on          = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    redirect_valid  = 1'b1;
    redirect        = '0;
    redirect.kind   = RDR_TRAP;
    redirect.target = 64'h0000_0000_8000_0000;
    redirect.priv   = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    if (!restart_valid) fail("lock at restart: no restart after the first redirect");
    first = restart.next_ftq;

    // Three sequential windows, all fetched
    pc          = 48'h8000_0000;
    fetch_ready = 1'b1;
    for (int k = 0; k < 3; k++) begin
      alloc_valid         = '0;
      alloc_valid[0]      = 1'b1;
      alloc[0]            = '0;
      alloc[0].pc         = pc;
      alloc[0].end_parcel = parcel_t'(Parcels - 1);
      alloc[0].target     = {pc[47:5] + 43'd1, 5'd0};
      pc                  = {pc[47:5] + 43'd1, 5'd0};
      @(negedge clk);
      if (!alloc_ready) fail("lock at restart: allocation refused");
    end
    alloc_valid = '0;
    repeat (3) @(negedge clk);
    if (fetch_valid) fail("lock at restart: a fetch request is still held");

    // Decode restart after the second entry
    dec_redirect_valid      = 1'b1;
    dec_redirect            = '0;
    dec_redirect.kind       = DRD_MISSED_JUMP;
    dec_redirect.ftq        = ftq_inc(first, 1);
    dec_redirect.end_parcel = parcel_t'(Parcels - 1);
    dec_redirect.taken      = 1'b1;
    dec_redirect.cf         = CF_JUMP;
    dec_redirect.target     = 64'h0000_0000_8000_1000;
    @(negedge clk);
    dec_redirect_valid = 1'b0;
    if (!fetch_valid || !fetch.redirect || !fetch_flush.valid || !fetch_flush.all) begin
      fail("lock at restart: no restart request with the decode flush");
    end

    // Lock at the restart entry while the I-cache refuses the request
    lock_at       = fetch.ftq;
    fetch_ready   = 1'b0;
    lb_lock_valid = 1'b1;
    lb_lock_ftq   = lock_at;
    lb_active     = 1'b1;
    @(negedge clk);
    lb_lock_valid = 1'b0;
    if (!fetch_valid || !fetch.redirect) fail("lock at restart: the lock withdrew the restart request");

    // Take it, then nothing more during the replay
    fetch_ready = 1'b1;
    restarts    = 0;
    for (int k = 0; k < 12; k++) begin
      if (fetch_valid && fetch.redirect) restarts++;
      if (fetch_valid && !fetch.redirect) fail("lock at restart: fetch request sent during the replay");
      @(negedge clk);
    end
    if (restarts != 1) fail($sformatf("lock at restart: %0d restart requests taken", restarts));

    // The exit resumes at the lock entry with an ordinary request
    alloc_valid         = '0;
    alloc_valid[0]      = 1'b1;
    alloc[0]            = '0;
    alloc[0].pc         = 48'h8000_1000;
    alloc[0].end_parcel = parcel_t'(Parcels - 1);
    alloc[0].target     = 48'h8000_1020;
    @(negedge clk);
    if (!alloc_ready) fail("lock at restart: allocation refused after the restart");
    alloc_valid   = '0;
    lb_exit_valid = 1'b1;
    lb_exit       = '0;
    lb_exit.ftq   = lock_at;
    @(negedge clk);
    lb_exit_valid = 1'b0;
    lb_active     = 1'b0;
    waited        = 0;
    while (!fetch_valid && (waited < 10)) begin
      @(negedge clk);
      waited++;
    end
    if (!fetch_valid || fetch.redirect || (fetch.ftq != lock_at)) begin
      fail($sformatf("lock at restart: after the exit valid %0b redirect %0b entry %0d, expected an ordinary request for entry %0d",
                     fetch_valid, fetch.redirect, fetch.ftq.idx, lock_at.idx));
    end
    $display("lock at restart: locked at restart entry %0d with its request refused, one restart taken, resumed at entry %0d",
             lock_at.idx, fetch.ftq.idx);
    @(negedge clk);
    drive_idle();
  endtask

  // --------------------------------------------------------------------------
  // Directed restarts with the uop cache on
  // --------------------------------------------------------------------------

  // Allocation of one window on predictor port k
  task automatic put_window(int k, logic [47:0] pc, logic [47:0] target);
    alloc_valid[k]       = 1'b1;
    alloc[k]             = '0;
    alloc[k].pc          = pc;
    alloc[k].end_parcel  = parcel_t'(Parcels - 1);
    alloc[k].target      = target;
  endtask

  // A back-end restart to the last parcel of a window runs both paths, and
  // legacy fetch holds the request of the carried-in window. The target
  // passes and that window fails its check, so the legacy path is flushed and
  // resumes at the window. The held request must be withdrawn in the cycle
  // of the resume, and fetch must then request the window once, from its
  // start.
  task automatic directed_withdraw_at_resume();
    logic [47:0] target_pc;
    logic [47:0] window_pc;
    ftq_ptr_t    target_at;
    ftq_ptr_t    window_at;
    int          requests;
    int          earlier;

    @(negedge clk);
    drive_idle();
    fetch_ready    = 1'b0;
    prefetch_ready = 1'b0;
    train_ready    = 1'b1;
    uc_on          = 1'b1;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    target_pc        = 48'h8000_0000 + 48'(WindowBytes - 2);
    window_pc        = 48'h8000_0000 + 48'(WindowBytes);
    redirect_valid   = 1'b1;
    redirect         = '0;
    redirect.kind    = RDR_TRAP;
    redirect.target  = {16'h0, target_pc};
    redirect.priv    = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    #1;
    if (!restart_valid || !fetch_valid || !fetch.redirect) begin
      fail("withdraw at resume: no restart request after the redirect");
    end
    if (path_mode != flu_ftq_pkg::PATH_BOTH) fail("withdraw at resume: the restart runs one path");
    target_at   = restart.next_ftq;
    window_at   = ftq_inc(target_at, 1);
    both_target = target_at;
    paths_both  = 1'b1;

    // Target and window allocated, the restart request and both uop-cache
    // requests taken
    put_window(0, target_pc, window_pc);
    put_window(1, window_pc, window_pc + 48'(WindowBytes));
    fetch_ready = 1'b1;
    uc_req_take = (uc_req_valid == 2'b11) ? 2 : 0;
    if (uc_req_valid != 2'b11) fail("withdraw at resume: no head requests for the target and window");
    if (!alloc_ready) fail("withdraw at resume: allocation refused");
    @(negedge clk);
    alloc_valid = '0;
    uc_req_take = '0;
    fetch_ready = 1'b0;

    // The I-cache holds the request of the carried-in window
    repeat (2) @(negedge clk);
    if (!fetch_valid || fetch.redirect || (fetch.ftq != window_at) || (trim_ftq != window_at)) begin
      fail("withdraw at resume: no request held for the carried-in window");
    end

    // The target passed, the window fails its check
    uc_fail_valid = 1'b1;
    uc_fail_ftq   = window_at;
    @(negedge clk);
    uc_fail_valid = 1'b0;
    paths_both    = 1'b0;
    earlier       = miss_pulses;
    if (!legacy_flush) fail("withdraw at resume: no legacy flush after the failed window");
    if (fetch_valid) fail("withdraw at resume: the held request is offered in the flush cycle");

    // One request for the window from its start
    fetch_ready = 1'b1;
    requests    = 0;
    for (int k = 0; k < 12; k++) begin
      @(negedge clk);
      if (fetch_valid) begin
        requests++;
        if (fetch.redirect || (fetch.ftq != window_at) || (fetch.pc[47:0] != window_pc)) begin
          fail($sformatf("withdraw at resume: request for entry %0d pc %h, expected entry %0d pc %h",
                         fetch.ftq.idx, fetch.pc[47:0], window_at.idx, window_pc));
        end
      end
    end
    if (requests != 1) fail($sformatf("withdraw at resume: %0d requests for the window", requests));
    if (miss_pulses - earlier != 1) begin
      fail($sformatf("withdraw at resume: %0d uop-cache miss events for the resumed window", miss_pulses - earlier));
    end
    $display("withdraw at resume: window request of entry %0d withdrawn at the resume and sent again once",
             window_at.idx);
    @(negedge clk);
    drive_idle();
    uc_on = 1'b0;
  endtask

  // A mispredict in a nearly full queue restarts with fewer than three
  // entries free, so allocation waits for a retire. The uop cache must not
  // be asked for the target before the predictor has written its entry,
  // because the output stage rebuilds every uop PC from that entry.
  task automatic directed_restart_without_room();
    logic [47:0] pc;
    logic [47:0] target_pc;
    ftq_ptr_t    first;
    ftq_ptr_t    target_at;
    int          live;
    int          waited;
    int          alloc_at;
    int          request_at;

    @(negedge clk);
    drive_idle();
    fetch_ready    = 1'b1;
    prefetch_ready = 1'b0;
    train_ready    = 1'b1;
    uc_on          = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    redirect_valid  = 1'b1;
    redirect        = '0;
    redirect.kind   = RDR_TRAP;
    redirect.target = 64'h0000_0000_8000_0000;
    redirect.priv   = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    first = restart.next_ftq;

    // One window per cycle until allocation stops, every one fetched
    pc   = 48'h8000_0000;
    live = 0;
    #1;
    while (alloc_ready && (live < FtqDepth)) begin
      put_window(0, pc, pc + 48'(WindowBytes));
      pc = pc + 48'(WindowBytes);
      live++;
      @(negedge clk);
      alloc_valid = '0;
      #1;
    end
    repeat (4) @(negedge clk);
    if (FtqDepth - live >= PredWindows) fail($sformatf("no room: %0d entries live", live));

    // Mispredict of the youngest entry, whose restart leaves the same room
    uc_on                = 1'b1;
    target_pc            = 48'h8000_4000 + 48'(WindowBytes - 2);
    resolve_valid        = 1'b1;
    resolve              = '0;
    resolve.kind         = RES_MISPREDICT;
    resolve.ftq          = ftq_inc(first, live - 1);
    resolve.offset       = '0;
    resolve.cf           = CF_BRANCH;
    resolve.taken        = 1'b1;
    resolve.target       = {16'h0, target_pc};
    @(negedge clk);
    resolve_valid = 1'b0;
    #1;
    if (!restart_valid || (path_mode != flu_ftq_pkg::PATH_BOTH)) begin
      fail("no room: the mispredict did not restart both paths");
    end
    target_at   = restart.next_ftq;
    both_target = target_at;
    paths_both  = 1'b1;

    // Retire the older entries a few cycles later. The target entry is
    // allocated once room is free, and its uop-cache requests may go only
    // from the allocation cycle on.
    alloc_at   = -1;
    request_at = -1;
    waited     = 0;
    while ((request_at < 0) && (waited < 40)) begin
      alloc_valid  = '0;
      retire_valid = (waited == 6);
      retire_ftq   = ftq_inc(first, live - 2);
      #1;
      if ((alloc_at < 0) && alloc_ready) begin
        put_window(0, target_pc, target_pc + 48'd2);
        put_window(1, target_pc + 48'd2, target_pc + 48'd2 + 48'(WindowBytes));
        alloc_at = waited;
      end
      if (uc_req_valid != '0) begin
        request_at = waited;
        if ((alloc_at < 0) || (uc_req[0].ftq != target_at) ||
            (uc_req[0].window != target_pc[47:WindowLsb])) begin
          fail($sformatf("no room: uop-cache request for entry %0d window %h in cycle %0d, target entry %0d allocated in cycle %0d",
                         uc_req[0].ftq.idx, uc_req[0].window, waited, target_at.idx, alloc_at));
        end
        uc_req_take = 2;
      end
      @(negedge clk);
      uc_req_take  = '0;
      retire_valid = 1'b0;
      waited++;
    end
    alloc_valid = '0;
    if (alloc_at < 0) fail("no room: the target entry was never allocated");
    if (request_at < 0) fail("no room: no uop-cache request for the target");
    $display("no room: restart with %0d entries free, target allocated %0d and requested %0d cycles after the restart",
             FtqDepth - live, alloc_at, request_at);
    @(negedge clk);
    drive_idle();
    uc_on = 1'b0;
  endtask

  // A trap-and-redirect with the uop cache on runs both paths, and the merge
  // then fails the target. The miss event must come once for the target,
  // in the cycle after the failure, and once for each of the two ordinary
  // requests that the legacy path sends after it. With the uop cache off,
  // the requests that follow must give none.
  task automatic directed_target_miss();
    logic [47:0] pc;
    ftq_ptr_t    target_at;
    int          earlier;
    int          requests;

    @(negedge clk);
    drive_idle();
    fetch_ready    = 1'b1;
    prefetch_ready = 1'b0;
    train_ready    = 1'b1;
    uc_on          = 1'b1;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    redirect_valid  = 1'b1;
    redirect        = '0;
    redirect.kind   = RDR_TRAP;
    redirect.target = 64'h0000_0000_8000_0000;
    redirect.priv   = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    #1;
    if (!restart_valid || (path_mode != flu_ftq_pkg::PATH_BOTH)) begin
      fail("target miss: the redirect did not restart both paths");
    end
    target_at   = restart.next_ftq;
    both_target = target_at;
    paths_both  = 1'b1;

    // Target and two windows after it, the target's request taken
    pc = 48'h8000_0000;
    for (int k = 0; k < PredWindows; k++) begin
      put_window(k, pc, pc + 48'(WindowBytes));
      pc = pc + 48'(WindowBytes);
    end
    if (!alloc_ready) fail("target miss: allocation refused");
    if (uc_req_valid != 2'b01) fail("target miss: no head request for the target alone");
    uc_req_take = 1;
    @(negedge clk);
    alloc_valid = '0;
    uc_req_take = '0;
    repeat (3) @(negedge clk);
    if (fetch_valid) fail("target miss: legacy fetch goes on while both paths run");

    // The merge fails the target
    earlier       = miss_pulses;
    uc_fail_valid = 1'b1;
    uc_fail_ftq   = target_at;
    @(negedge clk);
    uc_fail_valid = 1'b0;
    paths_both    = 1'b0;
    requests      = 0;
    for (int k = 0; k < 8; k++) begin
      if (fetch_valid && fetch_ready) requests++;
      @(negedge clk);
    end
    if (requests != PredWindows - 1) fail($sformatf("target miss: %0d requests after the failure", requests));
    if (miss_pulses - earlier != PredWindows) begin
      fail($sformatf("target miss: %0d uop-cache miss events, expected %0d", miss_pulses - earlier, PredWindows));
    end

    // The same with the uop cache off
    uc_on   = 1'b0;
    earlier = miss_pulses;
    for (int k = 0; k < PredWindows; k++) begin
      put_window(k, pc, pc + 48'(WindowBytes));
      pc = pc + 48'(WindowBytes);
    end
    @(negedge clk);
    alloc_valid = '0;
    requests    = 0;
    for (int k = 0; k < 8; k++) begin
      if (fetch_valid && fetch_ready) requests++;
      @(negedge clk);
    end
    if (requests != PredWindows) fail($sformatf("target miss: %0d requests with the uop cache off", requests));
    if (miss_pulses != earlier) fail("target miss: miss event with the uop cache off");
    $display("target miss: failed target entry %0d and %0d requests after it counted, %0d requests with the uop cache off not counted",
             target_at.idx, PredWindows - 1, requests);
    @(negedge clk);
    drive_idle();
  endtask

  // Trap-and-redirects with the uop cache on that set and clear single-step
  // in turn. Each restart's path choice must follow the redirect's own
  // single-step, not the context of the redirect before it: with it set the
  // legacy path runs alone and no uop-cache request is offered, and with it
  // clear both paths run and the target is requested in the cycle after the
  // transfer. A fusion-suppress refetch at the end runs the legacy path
  // alone with single-step off, so its own request counts a miss, and so do
  // the two ordinary requests after it.
  task automatic directed_step_restarts();
    logic [47:0] pc;
    bit          steps [5];
    ftq_ptr_t    target_at;
    int          earlier;
    int          requests;

    steps = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1};

    @(negedge clk);
    drive_idle();
    fetch_ready    = 1'b1;
    prefetch_ready = 1'b0;
    train_ready    = 1'b1;
    uc_on          = 1'b1;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    pc = 48'h8000_0000;
    foreach (steps[k]) begin
      earlier                  = miss_pulses;
      redirect_valid           = 1'b1;
      redirect                 = '0;
      redirect.kind            = RDR_TRAP;
      redirect.target          = {16'h0, pc};
      redirect.priv            = PRIV_M;
      redirect.single_step     = steps[k];
      @(negedge clk);
      redirect_valid = 1'b0;
      paths_both     = 1'b0;
      #1;
      if (!restart_valid || !fetch_valid || !fetch.redirect) begin
        fail($sformatf("step restarts: no restart request after redirect %0d", k));
      end
      target_at = restart.next_ftq;
      if (steps[k]) begin
        if (path_mode != flu_ftq_pkg::PATH_LEGACY) begin
          fail($sformatf("step restarts: redirect %0d sets single-step and runs path mode %0d", k, path_mode));
        end
        if (uc_req_valid != '0) fail($sformatf("step restarts: uop-cache request after redirect %0d with single-step", k));
      end else begin
        if (path_mode != flu_ftq_pkg::PATH_BOTH) begin
          fail($sformatf("step restarts: redirect %0d clears single-step and runs path mode %0d", k, path_mode));
        end
        if (!uc_req_valid[0] || !uc_req[0].now || (uc_req[0].ftq != target_at) ||
            (uc_req[0].window != pc[47:WindowLsb])) begin
          fail($sformatf("step restarts: no head request for target entry %0d after redirect %0d", target_at.idx, k));
        end
        paths_both  = 1'b1;
        both_target = target_at;
      end

      // Target and the window after it, then a few quiet cycles
      put_window(0, pc, pc + 48'(WindowBytes));
      put_window(1, pc + 48'(WindowBytes), pc + 48'(2 * WindowBytes));
      @(negedge clk);
      alloc_valid = '0;
      for (int cycle_count = 0; cycle_count < 6; cycle_count++) begin
        if (steps[k] && (uc_req_valid != '0)) begin
          fail($sformatf("step restarts: uop-cache request under single-step after redirect %0d", k));
        end
        @(negedge clk);
      end
      if (miss_pulses != earlier) begin
        fail($sformatf("step restarts: %0d miss events after redirect %0d", miss_pulses - earlier, k));
      end
      pc = pc + 48'h100;
    end

    // Fusion-suppress refetch with single-step off
    earlier              = miss_pulses;
    redirect_valid       = 1'b1;
    redirect             = '0;
    redirect.kind        = RDR_FUSE_SUPPRESS;
    redirect.target      = {16'h0, pc};
    redirect.priv        = PRIV_M;
    @(negedge clk);
    redirect_valid = 1'b0;
    paths_both     = 1'b0;
    #1;
    if (path_mode != flu_ftq_pkg::PATH_LEGACY) fail("step restarts: fusion-suppress refetch leaves the legacy path");
    requests = 0;
    for (int k = 0; k < PredWindows; k++) begin
      put_window(k, pc, pc + 48'(WindowBytes));
      pc = pc + 48'(WindowBytes);
    end
    for (int k = 0; k < 8; k++) begin
      if (fetch_valid && fetch_ready) requests++;
      @(negedge clk);
      alloc_valid = '0;
    end
    if (requests != PredWindows) fail($sformatf("step restarts: %0d requests after the refetch", requests));
    if (miss_pulses - earlier != PredWindows) begin
      fail($sformatf("step restarts: %0d miss events for the refetch and its %0d entries", miss_pulses - earlier,
                     PredWindows));
    end
    $display("step restarts: path choice followed the single-step of five redirects, refetch counted %0d misses for %0d requests",
             miss_pulses - earlier, requests);
    @(negedge clk);
    drive_idle();
    uc_on = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end

    trace = $test$plusargs("trace");
    directed      = 1'b0;
    lb_lock_valid = 1'b0;
    lb_lock_ftq   = '0;
    lb_take       = '0;
    lb_exit_valid = 1'b0;
    lb_exit       = '0;
    lb_active     = 1'b0;
    uc_on         = 1'b0;
    uc_req_take   = '0;
    uc_fail_valid = 1'b0;
    uc_fail_ftq   = '0;
    #1 rst_n = 1'b0;
    drive_idle();
    fetch_ready       = 1'b0;
    prefetch_ready    = 1'b0;
    train_ready       = 1'b0;
    redirect          = '0;
    resolve           = '0;
    retire_ftq        = '0;
    dec_redirect      = '0;
    seq_ftq           = '0;
    seq_vstate        = '0;
    seq_sp_delta      = '0;
    refetch_ptr       = '0;
    for (int k = 0; k < PredWindows; k++) begin
      alloc[k] = '0;
      bp2[k]   = '0;
    end
    bp1 = '0;
    for (int k = 0; k < DecodeWidth; k++) begin
      dec_cf[k] = '0;
    end
    for (int k = 0; k < FetchBufWindows; k++) align_ptr[k] = '0;
    for (int k = 0; k < RenameWidth; k++) out_ptr[k] = '0;
    phase_retire      = 30;
    phase_flush       = 3;
    phase_train_ready = 70;
    phase_uc          = 1'b0;
    first_after_reset = 1'b0;
    reset_done        = 1'b0;
    stale_driven      = 1'b0;
    reset_at          = Cycles / 2 + $urandom_range(999, 0);
    model_reset();

    repeat (4) @(posedge clk);

    // The restart cases alone, which also run at the reduced sizes of the
    // proofs, where the random model does not fit
    if ($test$plusargs("restart_cases")) begin
      directed = 1'b1;
      directed_withdraw_at_resume();
      directed_restart_without_room();
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $fatal(1, "TEST FAILED with %0d errors", errors);
      end
      $finish;
    end

    @(posedge clk);
    #1 rst_n = 1'b1;
    first_after_reset = 1'b1;

    while (cycle < Cycles) begin
      @(posedge clk);

      // Slow retire phases fill the queue and busy ones stress the priority
      if ((cycle % 1000) == 0) begin
        phase_retire      = chance(30) ? 2 : $urandom_range(60, 15);
        phase_flush       = chance(30) ? 12 : $urandom_range(4, 1);
        phase_train_ready = chance(30) ? 10 : 80;
        phase_uc          = chance(50);
      end

      if ((cycle >= reset_at) && !reset_done) begin
        reset_done = 1'b1;
        @(negedge clk);
        rst_n = 1'b0;
        cov_reset_mid++;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
    end

    repeat (DrainCycles) @(posedge clk);

    if (m_retire != fetched_limit()) fail("retire did not drain");
    if (m_train_valid || m_pick_valid || (m_head != m_retire)) fail("training did not drain");

    $display("coverage: redirect+resolve %0d, redirect+retire %0d, stale resolve %0d, queue full %0d",
             cov_redirect_resolve, cov_redirect_retire, cov_stale_resolve, cov_queue_full);
    $display("coverage: triple alloc %0d, bp2 override %0d, bp1 override %0d, decode redirect %0d",
             cov_triple_alloc, cov_bp2_override, cov_bp1_override, cov_decode_redirect);
    $display("coverage: decode ignored %0d, reset %0d, redirect after reset %0d, noncanonical %0d",
             cov_decode_ignored, cov_reset_mid, cov_redirect_first, cov_noncanonical);
    $display("coverage: vtype %0d, resolve %0d, trained %0d, fetches %0d, restart into full queue %0d",
             cov_vtype, cov_resolve, cov_trained, cov_fetches, cov_bypass_full);
    $display("coverage: retired fence or sfence entry left untrained %0d, decode redirect for a dropped entry %0d",
             cov_untrained, cov_decode_dropped);
    $display("coverage: resolve+decode %0d, decode+predictor update %0d, bp2+bp1 override %0d",
             cov_resolve_decode, cov_decode_bp, cov_bp2_bp1);
    $display("coverage: override of the youngest entry %0d", cov_override_youngest);
    $display("coverage: sequential fetch past the hole %0d (from the allocation %0d), decode fall-through past the hole %0d",
             cov_hole_fetch, cov_hole_bypass, cov_hole_decode);
    $display("coverage: vtype return beside a trap-and-redirect %0d, override falling into the hole %0d",
             cov_vtype_redirect, cov_hole_override);
    $display("coverage: uop-cache miss events %0d, requests taken with the uop cache off %0d, off for a flush %0d, under single-step %0d, restart requests counted %0d",
             cov_miss_pulse, cov_miss_uc_off, cov_miss_flush_off, cov_miss_step_off, cov_miss_restart);

    if ((cov_redirect_resolve == 0) || (cov_redirect_retire == 0) || (cov_stale_resolve == 0)
        || (cov_queue_full == 0) || (cov_triple_alloc == 0) || (cov_bp2_override == 0)
        || (cov_reset_mid == 0) || (cov_redirect_first < 2) || (cov_bp1_override == 0)
        || (cov_decode_redirect == 0) || (cov_decode_dropped == 0) || (cov_untrained == 0)
        || (cov_resolve_decode == 0) || (cov_decode_bp == 0) || (cov_bp2_bp1 == 0)
        || (cov_hole_fetch == 0) || (cov_hole_bypass == 0) || (cov_hole_decode == 0)
        || (cov_hole_override == 0) || (cov_vtype_redirect == 0) || (cov_miss_pulse == 0)
        || (cov_miss_uc_off == 0) || (cov_miss_flush_off == 0) || (cov_miss_step_off == 0)
        || (cov_miss_restart == 0)) begin
      fail("a required case was not reached");
    end

    directed_loop_lock();
    directed_lock_at_restart();
    directed_withdraw_at_resume();
    directed_restart_without_room();
    directed_target_miss();
    directed_step_restarts();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $fatal(1, "watchdog expired");
  end

endmodule

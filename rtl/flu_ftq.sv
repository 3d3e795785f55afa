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
  output logic [UcReqPorts-1:0]        uc_req_valid_o,
  output uc_req_t                      uc_req_o            [UcReqPorts],
  input  logic [UcReqCountWidth-1:0]   uc_req_take_i,
  output logic                         uc_flush_valid_o,
  output ftq_ptr_t                     uc_flush_from_o,

  input  vstate_t                      merge_vstate_i,
  input  logic                         uc_pass_valid_i,
  input  ftq_ptr_t                     uc_pass_next_i,
  input  logic                         uc_fail_valid_i,
  input  ftq_ptr_t                     uc_fail_ftq_i,
  input  logic                         trim_done_i,
  input  logic                         trim_pass_i,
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
  output ftq_ptr_t                     trim_ftq_o,
  output ftq_mask_t                    hint_hit_o,
  output logic                         suppress_valid_o,
  output ftq_ptr_t                     suppress_ftq_o,
  output logic                         legacy_flush_o,
  output logic                         legacy_restore_o,
  output vstate_t                      legacy_vstate_o,

  input  logic                         lb_lock_valid_i,
  input  ftq_ptr_t                     lb_lock_ftq_i,
  output logic [LoopStream-1:0]        lb_entry_valid_o,
  output lb_entry_t                    lb_entry_o          [LoopStream],
  input  logic [1:0]                   lb_entry_take_i,
  input  logic                         lb_exit_valid_i,
  input  lb_exit_t                     lb_exit_i,
  input  logic                         lb_active_i,
  output logic                         lb_exit_o,
  output sp_delta_t                    lb_exit_sp_delta_o,
  output vstate_t                      lb_exit_vstate_o,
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

  localparam logic [FtqIdxWidth:0] One = (FtqIdxWidth + 1)'(1);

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
  logic          pick_valid_q;
  logic          pick_valid_d;
  ftq_slot_t     pick_q;
  logic          train_valid_q;
  logic          train_valid_d;
  bp_train_t     train_q;

  ftq_count_t    used;
  logic          alloc_space;

  assign used        = ftq_distance(head_q, tail_q);
  assign alloc_space = (used <= ftq_count_t'(AllocLimit));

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
  ftq_ptr_t                lb_exit_ftq;
  logic                    lb_follow;
  ftq_ptr_t                lb_base;
  ftq_ptr_t                info_ptr       [InfoPorts];
  ftq_info_t               info           [InfoPorts];
  ftq_mask_t               train_flags;
  ftq_ptr_t                train_ptr;
  bp_train_t               train_record;
  ftq_ptr_t                ckpt_ptr;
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
    .train_ftq_i        (pick_q),
    .train_record_o     (train_record),
    .ckpt_ftq_i         (ckpt_ptr.idx),
    .ckpt_o             (ckpt_read),
    .branch_ftq_i       (resolve_i.ftq.idx),
    .branch_window_o    (branch_window),
    .refetch_ftq_i      (refetch_ptr_i.idx),
    .refetch_vstate_o   (refetch_vstate_o),
    .refetch_sp_delta_o (refetch_sp_delta_o)
  );

  // --------------------------------------------------------------------------
  // Flush select
  // --------------------------------------------------------------------------

  logic                    flush_all_q;
  fetch_flush_t            fetch_flush_q;
  logic                    decode_quiet;
  logic                    resolve_cut;
  logic                    decode_cut;
  logic                    src_redirect;
  logic                    src_resolve;
  logic                    src_decode;
  logic                    restart_take;
  logic                    flush_back;
  logic [UpdatePorts-1:0]  override_live;
  logic [UpdatePorts-1:0]  override_pick;
  logic                    override_any;
  ftq_ptr_t                override_tail  [UpdatePorts];
  ftq_ptr_t                restart_tail;

  // Ignore decode output while a full fetch-side flush is on the wires,
  // because it belongs to the flushed path.
  assign decode_quiet = (fetch_flush_q.valid && fetch_flush_q.all) || legacy_flush_o || lb_hold;

  assign resolve_cut = resolve_fire && (resolve_i.kind == RES_MISPREDICT)
                       && ftq_in_range(resolve_i.ftq, head_q, tail_q);
  assign decode_cut  = dec_redirect_valid_i && !decode_quiet
                       && ftq_in_range(dec_redirect_i.ftq, head_q, tail_q);

  // Back-end and decode sources
  assign src_redirect = redirect_fire;
  assign src_resolve  = resolve_cut && !redirect_fire;
  assign src_decode   = decode_cut && !resolve_cut && !redirect_fire;
  assign restart_take = redirect_fire || resolve_cut || decode_cut;
  assign flush_back   = redirect_fire || resolve_cut;

  // The predictor's overrides arrive last, so each one's new tail and its
  // effects are formed in parallel and a one-hot pick selects them at the end.
  // BP2 wins over BP1, and the BP2 windows in order.
  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override
    assign override_live[port] = update_valid[port] && update_data[port].overrides
                                 && ftq_in_range(update_data[port].ftq, head_q, tail_q);
    assign override_tail[port] = ftq_inc(update_data[port].ftq, One);
  end

  always_comb begin
    logic earlier;
    earlier = restart_take;
    for (int port = 1; port < UpdatePorts; port++) begin
      override_pick[port] = override_live[port] && !earlier;
      earlier             = earlier || override_live[port];
    end
    override_pick[0] = override_live[0] && !earlier;
  end

  assign override_any = |override_pick;

  // --------------------------------------------------------------------------
  // Corrections and cuts
  // --------------------------------------------------------------------------

  parcel_t       resolve_end;
  vaddr_t        resolve_return;
  window_addr_t  branch_window_next;

  // Kept off the parcel path, which waits for the branch mask
  assign branch_window_next = branch_window + window_addr_t'(1);

  // Corrections land only on entries older than the cut. A cut by decode or
  // the back end replaces any correction of its own entry. The take ignores
  // the predictor's valid bits and overrides, which arrive late. Every valid
  // update lies at or before its own override, and a BP1 update beside a BP2
  // override names an entry that the override drops, where the write is
  // never read.
  // Each pointer is compared with every cut in parallel, and the cut found
  // picks the result.
  function automatic logic update_below_cut(ftq_ptr_t ptr);
    logic below_resolve;
    logic below_decode;
    below_resolve = ftq_before(ptr, resolve_i.ftq, head_q);
    below_decode  = ftq_before(ptr, dec_redirect_i.ftq, head_q);
    if (redirect_fire) begin
      return 1'b0;
    end else if (resolve_cut) begin
      return below_resolve;
    end else if (decode_cut) begin
      return below_decode;
    end
    return 1'b1;
  endfunction

  always_comb begin
    update_take[0] = ftq_in_range(bp1_update_i.ftq, head_q, tail_q)
                     && update_below_cut(bp1_update_i.ftq);
    for (int k = 0; k < PredWindows; k++) begin
      update_take[k+1] = ftq_in_range(bp2_update_i[k].ftq, head_q, tail_q)
                         && update_below_cut(bp2_update_i[k].ftq);
    end
  end

  // The branch's last parcel follows from its echoed offset and length. A
  // 32-bit transfer at offset -1 ends on parcel 0.
  always_comb begin
    logic signed [OffsetWidth:0] last;

    last = (OffsetWidth + 1)'(resolve_i.offset) + (OffsetWidth + 1)'(resolve_i.len32);
    resolve_end = (last < 0) ? '0 : parcel_t'(last);
    if (resolve_end == parcel_t'(Parcels - 1)) begin
      resolve_return = {branch_window_next, {WindowLsb{1'b0}}};
    end else begin
      resolve_return = {branch_window, resolve_end + parcel_t'(1), 1'b0};
    end
  end

  always_comb begin
    cut_valid = src_resolve || src_decode;
    if (src_resolve) begin
      cut = '{
        ftq:        resolve_i.ftq,
        pred:       '{
          end_parcel: resolve_end,
          taken:      resolve_i.taken,
          cf:         resolve_i.cf,
          target:     resolve_i.target[VaWidth-1:0]
        },
        mispredict: 1'b1
      };
    end else begin
      cut = '{
        ftq:        dec_redirect_i.ftq,
        pred:       '{
          end_parcel: dec_redirect_i.end_parcel,
          taken:      dec_redirect_i.taken,
          cf:         dec_redirect_i.cf,
          target:     dec_redirect_i.target
        },
        mispredict: 1'b0
      };
    end
  end

  // Decode-side writes stop with the flush that drops their path
  always_comb begin
    for (int k = 0; k < DecodeWidth; k++) begin
      branch_take[k] = dec_cf_valid_i[k] && !decode_quiet
                       && !redirect_fire
                       && ftq_in_range(dec_cf_i[k].ftq, head_q, tail_q);
    end
  end

  assign seq_take = seq_ckpt_valid_i && ftq_in_range(seq_ckpt_ftq_i, head_q, tail_q);

  // Trap, fence.i and sfence.vma entries free without training
  assign untrain_valid = redirect_fire && redirect_i.ftq_valid
                         && ((redirect_i.kind == RDR_TRAP)
                             || (redirect_i.kind == RDR_FENCE_I)
                             || (redirect_i.kind == RDR_SFENCE_VMA))
                         && ftq_in_range(redirect_i.ftq, head_q, tail_q);

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  logic                    strong_block;
  logic                    override_block;
  logic                    alloc_room;
  ftq_ptr_t                alloc_tail;

  // Any flush request blocks allocation, checked or not, to keep the
  // inputs' range compare out of the ready path.
  always_comb begin
    strong_block   = redirect_valid_i
                     || (resolve_valid_i && (resolve_i.kind == RES_MISPREDICT))
                     || (dec_redirect_valid_i && !decode_quiet);
    override_block = bp1_update_valid_i && bp1_update_i.overrides;
    for (int k = 0; k < PredWindows; k++) begin
      override_block = override_block || (bp2_update_valid_i[k] && bp2_update_i[k].overrides);
    end
  end

  assign alloc_room       = started_q && alloc_space && !strong_block;
  assign bp_alloc_ready_o = alloc_room && !override_block;
  assign bp_alloc_ftq_o   = tail_q;
  assign alloc_fire       = bp_alloc_valid_i & {PredWindows{bp_alloc_ready_o}};

  // Tail after this cycle's allocation, from the contiguous valid bits
  always_comb begin
    alloc_tail = tail_q;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k]) begin
        alloc_tail = ftq_inc(tail_q, (FtqIdxWidth + 1)'(k + 1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tail and retire pointers
  // --------------------------------------------------------------------------

  logic      retire_take;
  ftq_ptr_t  retire_step;
  ftq_ptr_t  decode_tail;
  ftq_ptr_t  decode_retire;
  ftq_ptr_t  override_retire [UpdatePorts];
  ftq_ptr_t  override_pick_tail;
  ftq_ptr_t  override_pick_retire;

  assign retire_take = retire_fire && ftq_in_range(retire_ftq_i, retire_q, tail_q);
  assign retire_step = retire_take ? ftq_inc(retire_ftq_i, One) : retire_q;
  assign decode_tail = ftq_inc(dec_redirect_i.ftq, One);

  // A decode redirect or an override can name an entry that retires in the
  // same cycle, so the retire pointer is clamped to its new tail. A
  // resolution cannot (asserted), and a trap-and-redirect cuts at the retire
  // pointer itself.
  assign decode_retire = ftq_before(decode_tail, retire_step, head_q) ? decode_tail : retire_step;

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override_retire
    assign override_retire[port] = ftq_before(override_tail[port], retire_step, head_q)
                                   ? override_tail[port] : retire_step;
  end

  always_comb begin
    override_pick_tail   = '0;
    override_pick_retire = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      override_pick_tail   = override_pick_tail | ({$bits(ftq_ptr_t){override_pick[port]}}
                                                   & override_tail[port]);
      override_pick_retire = override_pick_retire | ({$bits(ftq_ptr_t){override_pick[port]}}
                                                     & override_retire[port]);
    end
  end

  // An override request that is not live still holds back allocation
  always_comb begin
    if (restart_take) begin
      tail_d = restart_tail;
    end else if (override_any) begin
      tail_d = override_pick_tail;
    end else if (override_block) begin
      tail_d = tail_q;
    end else if (alloc_room) begin
      tail_d = alloc_tail;
    end else begin
      tail_d = tail_q;
    end

    if (src_decode) begin
      retire_d = decode_retire;
    end else if (override_any) begin
      retire_d = override_pick_retire;
    end else begin
      retire_d = retire_step;
    end
  end

  // --------------------------------------------------------------------------
  // Training and freeing
  // --------------------------------------------------------------------------

  ftq_mask_t  train_pending;
  logic       pick_wanted;
  logic       pick_free;
  logic       train_free;
  ftq_ptr_t   head_step;

  // The oldest retired entry with something to train is picked in one cycle
  // and its record is read in the next, so the search sees only registers.
  // The picked entry stays at the head until the read, so that its slot
  // cannot be allocated while it waits for the training register. A trap
  // that names it in the pick cycle clears its train flag, and the read
  // cycle then frees it without training.
  assign train_pending = train_flags & ftq_range_mask(head_q, retire_q)
                         & ~ftq_onehot(pick_valid_q, head_q.idx);
  assign train_ptr     = ftq_first(train_pending, head_q);
  assign pick_wanted   = train_flags[pick_q];
  assign train_free    = !train_valid_q || bp_train_ready_i;
  assign pick_free     = !pick_valid_q || train_free || !pick_wanted;

  always_comb begin
    train_valid_d = train_valid_q && !bp_train_ready_i;
    if (pick_valid_q && pick_wanted && train_free) begin
      train_valid_d = 1'b1;
    end

    pick_valid_d = 1'b0;
    if (!pick_free) begin
      head_step    = head_q;
      pick_valid_d = 1'b1;
    end else if (train_pending != '0) begin
      head_step    = train_ptr;
      pick_valid_d = 1'b1;
    end else begin
      head_step = retire_q;
    end
  end

  // Head clamped to the new tail of a cut among retired entries. Whether a
  // cut lies before the step is found from the pending mask in parallel with
  // the search, so that the clamp does not wait for the picked pointer.
  function automatic logic head_cut(ftq_ptr_t cut_tail);
    if (!pick_free) begin
      return 1'b0;
    end else if (train_pending != '0) begin
      return (train_pending & ftq_range_mask(head_q, cut_tail)) == '0;
    end
    return ftq_before(cut_tail, retire_q, head_q);
  endfunction

  logic [UpdatePorts-1:0]  override_clamp;
  logic                    head_clamp;

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override_head
    assign override_clamp[port] = head_cut(override_tail[port]);
  end

  always_comb begin
    if (src_decode) begin
      head_clamp = head_cut(decode_tail);
      head_d     = head_clamp ? decode_tail : head_step;
    end else begin
      head_clamp = |(override_pick & override_clamp);
      head_d     = head_clamp ? override_pick_tail : head_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      train_valid_q <= 1'b0;
    end else begin
      pick_valid_q  <= pick_valid_d;
      train_valid_q <= train_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else if (pick_free && (train_pending != '0)) begin
      pick_q <= train_ptr.idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_q && pick_wanted && train_free) begin
      train_q <= train_record;
    end
  end

  assign bp_train_valid_o = train_valid_q;
  assign bp_train_o       = train_q;

  // --------------------------------------------------------------------------
  // Restart target
  // --------------------------------------------------------------------------

  vaddr_t      restart_pc;
  logic        restart_noncanonical;
  logic        ckpt_live;
  bp_restart_t restart_d;

  // An override of the youngest entry drops nothing and sends no flush. In a
  // full queue its flush pointer would sit a whole depth from the head, which
  // ftq_older cannot order in the units downstream.
  logic [UpdatePorts-1:0] override_cuts;
  logic                   override_drops;

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override_cuts
    assign override_cuts[port] = (override_tail[port] != tail_q);
  end

  assign override_drops = |(override_pick & override_cuts);

  // A trap that names no entry restarts from the youngest entry's history.
  // The restart fields leave out the predictor's overrides, which never
  // restart and arrive late.
  always_comb begin
    if (redirect_fire) begin
      ckpt_ptr     = redirect_i.ftq_valid ? redirect_i.ftq : ftq_inc(tail_q, '1);
      restart_tail = retire_step;
    end else if (resolve_cut) begin
      ckpt_ptr     = resolve_i.ftq;
      restart_tail = ftq_inc(resolve_i.ftq, One);
    end else begin
      ckpt_ptr     = dec_redirect_i.ftq;
      restart_tail = decode_tail;
    end
    ckpt_live = ftq_in_range(ckpt_ptr, head_q, tail_q);
  end

  always_comb begin
    if (src_redirect) begin
      restart_pc           = redirect_i.target[VaWidth-1:0];
      restart_noncanonical = target_noncanonical(redirect_i.target[63:38], redirect_i.priv,
                                                 redirect_i.satp.mode);
    end else if (src_resolve) begin
      restart_pc           = resolve_i.target[VaWidth-1:0];
      restart_noncanonical = target_noncanonical(resolve_i.target[63:38], context_o.priv,
                                                 context_o.satp.mode);
    end else begin
      restart_pc           = dec_redirect_i.target;
      restart_noncanonical = 1'b0;
    end

    restart_d.pc          = restart_pc;
    restart_d.next_ftq    = restart_tail;
    restart_d.ckpt        = ckpt_live ? ckpt_read : '0;
    restart_d.apply       = !src_redirect;
    restart_d.cf          = CF_NONE;
    restart_d.taken       = 1'b0;
    restart_d.return_addr = '0;
    if (src_resolve) begin
      restart_d.cf          = resolve_i.cf;
      restart_d.taken       = resolve_i.taken;
      restart_d.return_addr = resolve_return;
    end else if (src_decode) begin
      restart_d.cf          = dec_redirect_i.cf;
      restart_d.taken       = dec_redirect_i.taken;
      restart_d.return_addr = dec_redirect_i.return_addr;
    end
  end

  // Bits above the virtual address must extend it under translation and be
  // zero without it (machine mode or Bare)
  function automatic logic target_noncanonical(logic [63:38] upper, priv_e priv,
                                               satp_mode_e mode);
    if ((priv == PRIV_M) || (mode == SATP_BARE)) begin
      return upper[63:VaWidth] != '0;
    end else if (mode == SATP_SV39) begin
      return (upper != '0) && (upper != '1);
    end
    return (upper[63:VaWidth-1] != '0) && (upper[63:VaWidth-1] != '1);
  endfunction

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
    .exit_o           (lb_exit_o),
    .exit_ftq_o       (lb_exit_ftq),
    .exit_vstate_o    (lb_exit_vstate_o),
    .exit_sp_delta_o  (lb_exit_sp_delta_o)
  );

  // --------------------------------------------------------------------------
  // Fetch and prefetch requests
  // --------------------------------------------------------------------------

  ftq_ptr_t fetch_unsent;
  vaddr_t   fetch_pc;
  vaddr_t   prefetch_pc;

  assign fetch_pc    = {info[FetchPort].window, parcel_t'(info[FetchPort].start), 1'b0};
  assign prefetch_pc = {info[PrefetchPort].window, parcel_t'(info[PrefetchPort].start), 1'b0};

  logic      fetch_allow;
  logic      fetch_resume;
  ftq_ptr_t  fetch_resume_ptr;
  ftq_ptr_t  path_next;

  flu_ftq_fetch u_fetch (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .allow_i                (fetch_allow),
    .resume_i               (fetch_resume),
    .resume_ptr_i           (fetch_resume_ptr),
    .follow_i               ((path_mode_o == PATH_UC) || lb_follow),
    .follow_ptr_i           (lb_follow ? lb_base : path_next),
    .head_i                 (head_q),
    .tail_i                 (tail_q),
    .restart_i              (restart_take),
    .restart_tail_i         (restart_tail),
    .cut_i                  (override_pick),
    .cut_tail_i             (override_tail),
    .restart_pc_i           (restart_pc),
    .restart_noncanonical_i (restart_noncanonical),
    .alloc_i                (alloc_fire[0]),
    .alloc_pc_i             (bp_alloc_i[0].pc),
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
    .unsent_o               (fetch_unsent)
  );

  // --------------------------------------------------------------------------
  // Delivery path
  // --------------------------------------------------------------------------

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
    .restart_suppress_i    (src_redirect && (redirect_i.kind == RDR_FUSE_SUPPRESS)),
    .restart_back_i        (flush_back),
    .cut_i                 (override_any),
    .cut_tail_i            (override_pick_tail),
    .info_ptr_o            (path_info_ptr),
    .info_i                (path_info),
    .fetch_ptr_i           (fetch_ptr),
    .fetch_info_i          (info[FetchPort]),
    .fetch_allow_o         (fetch_allow),
    .resume_valid_o        (fetch_resume),
    .resume_ptr_o          (fetch_resume_ptr),
    .fetch_sent_i          (fetch_req_valid_o && fetch_req_ready_i),
    .fetch_sent_redirect_i (fetch_req_o.redirect),
    .lookup_valid_o        (uc_lookup_valid_o),
    .lookup_o              (uc_lookup_o),
    .lookup_resp_valid_i   (uc_lookup_resp_valid_i),
    .lookup_resp_i         (uc_lookup_resp_i),
    .req_valid_o           (uc_req_valid_o),
    .req_o                 (uc_req_o),
    .req_take_i            (uc_req_take_i),
    .uc_flush_valid_o      (uc_flush_valid_o),
    .uc_flush_from_o       (uc_flush_from_o),
    .merge_vstate_i        (merge_vstate_i),
    .uc_pass_valid_i       (uc_pass_valid_i),
    .uc_pass_next_i        (uc_pass_next_i),
    .uc_fail_valid_i       (uc_fail_valid_i),
    .uc_fail_ftq_i         (uc_fail_ftq_i),
    .trim_done_i           (trim_done_i),
    .trim_pass_i           (trim_pass_i),
    .legacy_last_valid_i   (legacy_last_valid_i),
    .legacy_last_ftq_i     (legacy_last_ftq_i),
    .legacy_last_end_i     (legacy_last_end_i),
    .carry_out_valid_i     (carry_out_valid_i),
    .carry_out_ftq_i       (carry_out_ftq_i),
    .lb_hold_i             (lb_hold),
    .lb_lock_i             (lb_lock),
    .lb_lock_ftq_i         (lb_lock_ftq),
    .lb_exit_i             (lb_exit_o),
    .lb_exit_ftq_i         (lb_exit_ftq),
    .lb_exit_vstate_i      (lb_exit_vstate_o),
    .mode_o                (path_mode_o),
    .uc_next_o             (path_next),
    .uc_base_o             (uc_base_o),
    .legacy_base_o         (legacy_base_o),
    .trim_active_o         (trim_active_o),
    .trim_ftq_o            (trim_ftq_o),
    .hint_hit_o            (hint_hit_o),
    .suppress_valid_o      (suppress_valid_o),
    .suppress_ftq_o        (suppress_ftq_o),
    .legacy_flush_o        (legacy_flush_o),
    .legacy_restore_o      (legacy_restore_o),
    .legacy_vstate_o       (legacy_vstate_o),
    .path_switch_o         (path_switch_o),
    .uop_cache_miss_o      (uop_cache_miss_o)
  );

  assign path_head_o = head_q;

  // The uop cache is flushed in the restart cycle itself, so that it can
  // take the request for the restart target in the next cycle
  assign restart_now_o    = restart_take;
  assign flush_back_now_o = flush_back;

  // Entries are delivered up to the later of the legacy fetch pointer and
  // the next uop-cache request
  ftq_ptr_t deliver_limit;

  assign deliver_limit = ftq_before(fetch_unsent, path_next, head_q) ? path_next : fetch_unsent;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic         restart_valid_q;
  bp_restart_t  restart_q;
  logic         restore_valid_q;
  vstate_t      restore_vstate_q;
  sp_delta_t    restore_sp_delta_q;
  ftq_ptr_t     restore_ftq_q;
  context_t     context_q;
  logic         fence_i_q;
  logic         sfence_valid_q;
  sfence_t      sfence_q;
  logic         vtype_valid_q;
  vset_tag_t    vtype_tag_q;
  vtype_t       vtype_q;
  logic         decode_redirect_q;
  logic         backend_redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q          <= 1'b0;
      head_q             <= '0;
      retire_q           <= '0;
      tail_q             <= '0;
      restart_valid_q    <= 1'b0;
      flush_all_q        <= 1'b0;
      fetch_flush_q      <= '0;
      restore_valid_q    <= 1'b0;
      context_q          <= '{priv: PRIV_M, satp: '0, single_step: 1'b0};
      fence_i_q          <= 1'b0;
      sfence_valid_q     <= 1'b0;
      vtype_valid_q      <= 1'b0;
      decode_redirect_q  <= 1'b0;
      backend_redirect_q <= 1'b0;
    end else begin
      started_q          <= started_q || redirect_fire;
      head_q             <= head_d;
      retire_q           <= retire_d;
      tail_q             <= tail_d;
      restart_valid_q    <= restart_take;
      flush_all_q        <= flush_back;
      fetch_flush_q      <= '{
        valid: restart_take || override_drops,
        all:   restart_take,
        from:  tail_d
      };
      restore_valid_q    <= flush_back;
      if (src_redirect) begin
        context_q <= '{
          priv:        redirect_i.priv,
          satp:        redirect_i.satp,
          single_step: redirect_i.single_step
        };
      end
      fence_i_q          <= redirect_fire && (redirect_i.kind == RDR_FENCE_I);
      sfence_valid_q     <= redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA);
      vtype_valid_q      <= resolve_fire && (resolve_i.kind == RES_VTYPE);
      decode_redirect_q  <= src_decode;
      backend_redirect_q <= flush_back;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart_take) begin
      restart_q <= restart_d;
    end
    if (src_redirect) begin
      restore_vstate_q   <= redirect_i.vstate;
      restore_sp_delta_q <= redirect_i.sp_delta;
      restore_ftq_q      <= redirect_i.ftq_valid ? redirect_i.ftq : head_q;
    end else if (src_resolve) begin
      restore_vstate_q   <= resolve_i.vstate;
      restore_sp_delta_q <= resolve_i.sp_delta;
      restore_ftq_q      <= resolve_i.ftq;
    end
    if (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA)) begin
      sfence_q <= '{
        addr_valid: redirect_i.sfence_addr_valid,
        addr:       redirect_i.sfence_addr[VaWidth-1:0],
        asid_valid: redirect_i.sfence_asid_valid,
        asid:       redirect_i.sfence_asid
      };
    end
    if (resolve_fire && (resolve_i.kind == RES_VTYPE)) begin
      vtype_tag_q <= resolve_i.vstate.tag;
      vtype_q     <= resolve_i.vstate.vtype;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign bp_restart_valid_o   = restart_valid_q;
  assign bp_restart_o         = restart_q;
  assign flush_all_o          = flush_all_q;
  assign fetch_flush_o        = fetch_flush_q;
  assign restore_valid_o      = restore_valid_q;
  assign restore_vstate_o     = restore_vstate_q;
  assign restore_sp_delta_o   = restore_sp_delta_q;
  assign restore_ftq_o        = restore_ftq_q;
  assign context_o            = context_q;
  assign fence_i_o            = fence_i_q;
  assign sfence_valid_o       = sfence_valid_q;
  assign sfence_o             = sfence_q;
  assign vtype_return_valid_o = vtype_valid_q;
  assign vtype_return_tag_o   = vtype_tag_q;
  assign vtype_return_o       = vtype_q;
  assign decode_redirect_o    = decode_redirect_q;
  assign backend_redirect_o   = backend_redirect_q;

  // Fields the queue does not use
  logic unused_fields;

  assign unused_fields = ^{redirect_i.offset, dec_redirect_i.kind, dec_redirect_i.offset,
                          refetch_ptr_i.wrap};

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
  `FLU_ASSERT(RedirectAfterRetire_A,
              (redirect_fire && redirect_i.ftq_valid && started_q)
              |-> ((ftq_distance(head_q, redirect_i.ftq) <= ftq_distance(head_q, retire_step))
                   || (ftq_distance(head_q, redirect_i.ftq) > ftq_count_t'(FtqDepth))))

  // Handshakes
  `FLU_ASSERT(TrainStable_A,
              (bp_train_valid_o && !bp_train_ready_i)
              |=> (bp_train_valid_o && $stable(bp_train_o)))
  `FLU_ASSERT(RestartWithFetch_A,
              bp_restart_valid_o
              |-> (fetch_req_valid_o && fetch_req_o.redirect
                   && (fetch_req_o.ftq == bp_restart_o.next_ftq)
                   && (fetch_req_o.pc == bp_restart_o.pc)))

  // Flush outputs
  `FLU_ASSERT(RestoreWithFlush_A, restore_valid_o == flush_all_o)
  `FLU_ASSERT(FlushAllIsWhole_A, flush_all_o |-> (fetch_flush_o.valid && fetch_flush_o.all))
  `FLU_ASSERT(FenceWithFlush_A, (fence_i_o || sfence_valid_o) |-> flush_all_o)
  `FLU_ASSERT(RestartWithWholeFlush_A,
              bp_restart_valid_o == (fetch_flush_o.valid && fetch_flush_o.all))

  `FLU_ASSERT_KNOWN(RedirectValidKnown_A, redirect_valid_i)
  `FLU_ASSERT_KNOWN(ResolveValidKnown_A, resolve_valid_i)
  `FLU_ASSERT_KNOWN(RetireValidKnown_A, retire_valid_i)
  `FLU_ASSERT_KNOWN(AllocValidKnown_A, bp_alloc_valid_i)
  `FLU_ASSERT(AllocContiguous_A,
              ((bp_alloc_valid_i + PredWindows'(1)) & bp_alloc_valid_i) == '0)

  `FLU_COVER(QueueFull_C, used == ftq_count_t'(FtqDepth))
  `FLU_COVER(TripleAlloc_C, alloc_fire == '1)
  `FLU_COVER(ResolveDropped_C,
             resolve_fire && (resolve_i.kind == RES_MISPREDICT) && !resolve_cut)
  `FLU_COVER(RedirectWithResolve_C, redirect_fire && resolve_cut)
  `FLU_COVER(RedirectWithRetire_C, redirect_fire && retire_take)
  `FLU_COVER(Bp2Override_C, |override_pick[UpdatePorts-1:1])

endmodule

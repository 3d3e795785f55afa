// ============================================================================
// flu_top_cover.sv
// Test-plan cover points of the front end
// ============================================================================

module flu_top_cover
  import flu_pkg::*;
  import flu_seq_pkg::OP_VSEQ_MERGE;
(
  input logic                    clk_i,
  input logic                    rst_ni,

  // --------------------------------------------------------------------------
  // Ports of the block
  // --------------------------------------------------------------------------
  input logic [RenameWidth-1:0]  rename_valid_i,
  input rename_uop_t             rename_uop_i [RenameWidth],
  input logic                    rename_ready_i,

  input logic                    resolve_valid_i,
  input logic                    resolve_ready_i,
  input resolve_t                resolve_i,

  input logic                    redirect_valid_i,
  input logic                    redirect_ready_i,
  input redirect_t               redirect_i,

  input logic                    walk_req_valid_i,
  input logic                    walk_req_ready_i,
  input logic                    walk_resp_valid_i,
  input logic                    walk_resp_ready_i,
  input walk_resp_t              walk_resp_i,

  input logic                    axi_ar_valid_i,
  input logic                    axi_ar_ready_i,
  input logic [PaWidth-1:0]      axi_ar_addr_i,
  input logic [MissIdWidth-1:0]  axi_ar_id_i,
  input logic                    axi_r_valid_i,
  input logic                    axi_r_ready_i,
  input logic [MissIdWidth-1:0]  axi_r_id_i,
  input logic [1:0]              axi_r_resp_i,
  input logic                    axi_r_last_i,

  input logic                    inval_valid_i,
  input logic                    inval_ready_i,
  input line_addr_t              inval_line_i,

  input logic                    cfg_valid_i,
  input logic                    cfg_ready_i,
  input logic                    cfg_write_i,
  input logic [CfgAddrWidth-1:0] cfg_addr_i,
  input logic [CfgDataWidth-1:0] cfg_wdata_i,

  input event_t                  events_i,

  // --------------------------------------------------------------------------
  // Predictor nets
  // --------------------------------------------------------------------------
  input logic                    l0_hit_i,
  input logic                    btb_hit_i,
  input logic                    ras_restore_i,
  input logic [RasPtrWidth-1:0]  ras_restore_ptr_i,

  // --------------------------------------------------------------------------
  // Trim stage nets
  // --------------------------------------------------------------------------
  input logic                    trim_done_i,
  input logic                    trim_split_i
);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned   InvalWindow    = 24;
  localparam int unsigned   RaceFirst      = 2;
  localparam int unsigned   RaceLast       = 13;
  localparam int unsigned   LoopRecent     = 16;
  localparam int unsigned   RasDeep        = 10;
  localparam logic [1:0]    RespSlverr     = 2'b10;
  localparam offset_t       LastParcel     = offset_t'(Parcels - 1);
  localparam offset_t       CarriedOffset  = '1;

  localparam int unsigned   FuseKinds      = 8;

  localparam int unsigned   FillRecent     = 32;
  localparam int unsigned   ColdPasses     = 20;
  localparam int unsigned   BodyEntries    = 20;
  localparam int unsigned   SweepBefore    = 3;
  localparam int unsigned   SweepAfter     = 2;
  localparam int unsigned   SplitWindow    = 8;
  // The tag banks of the uop cache are selected by set bits [1:0], the two
  // window address bits above the window offset
  localparam int unsigned   TagBankBits    = 2;
  localparam int unsigned   SyncWindow     = 64;
  localparam logic [63:0]   Sv48Hole       = 64'hFFFF_8000_0000_0000;

  // Disable register bits
  localparam int unsigned   DisableL0      = 0;
  localparam int unsigned   DisableUc      = 4;
  localparam int unsigned   DisableSp      = 7;

  // Vector fields
  localparam logic [2:0]    Lmul1          = 3'b000;
  localparam logic [2:0]    Lmul2          = 3'b001;
  localparam logic [2:0]    Lmul4          = 3'b010;
  localparam logic [2:0]    Lmul8          = 3'b011;
  localparam logic [2:0]    LmulHalf       = 3'b111;
  localparam logic [2:0]    FunctFloatVV   = 3'b001;
  localparam logic [2:0]    FunctFloatVF   = 3'b101;
  localparam logic [3:0]    FunctFma       = 4'b1010;
  localparam logic [3:0]    FunctFmacc     = 4'b1011;
  localparam logic [3:0]    FunctWideFma   = 4'b1111;

  // --------------------------------------------------------------------------
  // Transfers
  // --------------------------------------------------------------------------

  logic redirect_fire;
  logic resolve_fire;
  logic mispredict_fire;
  logic transfer;
  logic inval_fire;
  logic ar_fire;
  logic r_fire;
  logic walk_req_fire;
  logic walk_resp_fire;
  logic cfg_disable_write;

  assign redirect_fire     = redirect_valid_i && redirect_ready_i;
  assign resolve_fire      = resolve_valid_i && resolve_ready_i;
  assign mispredict_fire   = resolve_fire && (resolve_i.kind == RES_MISPREDICT);
  assign transfer          = rename_valid_i[0] && rename_ready_i;
  assign inval_fire        = inval_valid_i && inval_ready_i;
  assign ar_fire           = axi_ar_valid_i && axi_ar_ready_i;
  assign r_fire            = axi_r_valid_i && axi_r_ready_i;
  assign walk_req_fire     = walk_req_valid_i && walk_req_ready_i;
  assign walk_resp_fire    = walk_resp_valid_i && walk_resp_ready_i;
  assign cfg_disable_write = cfg_valid_i && cfg_ready_i && cfg_write_i && (cfg_addr_i == CFG_DISABLE);

  function automatic line_addr_t line_of(logic [63:0] address);
    return line_addr_t'(address >> LineLsb);
  endfunction

  // --------------------------------------------------------------------------
  // Uops of a transfer
  // --------------------------------------------------------------------------

  logic [FuseKinds-1:0] fused_kind;
  logic [2:0]           fused_count;
  logic                 fault_next_page;
  logic                 fault_access;
  logic                 illegal_16;
  logic                 illegal_32;
  logic                 illegal_48;
  logic                 illegal_long;
  logic                 system_csr;
  logic                 system_ecall;
  logic                 system_ebreak;
  logic                 system_mret;
  logic                 system_sret;
  logic                 system_wfi;
  logic                 system_fence_i;
  logic                 system_sfence;
  logic [3:0]           lmul_seen;
  logic                 lmul_fractional;
  logic                 masked_fma_1;
  logic                 masked_fma_8;
  logic                 masked_wide_half;
  logic                 sp_sync;
  logic                 fma_pending;
  logic                 wide_pending;
  logic                 fma_pending_q;
  logic                 wide_pending_q;
  logic                 call;
  logic                 vset_then_taken;
  logic                 vsetvl_waiting;
  logic                 straddle_first;
  logic [2:0]           loop_head;
  logic                 loop_three_windows;
  logic [4:0]           loop_head_low;
  logic                 vsetvl_seen;
  logic                 vsetvli_seen;
  logic                 jump_taken;
  logic                 fault_page_hole;
  logic                 fault_access_zero;
  logic                 fault_access_pc;
  logic                 fault_access_next;
  logic                 bank_jump;
  logic                 vector_uop_seen;
  vtype_t               vector_vtype;
  logic                 back_three_windows;
  logic [63:0]          back_target;
  logic [5:0]           body_taken_q;
  logic [5:0]           body_run;
  logic [5:0]           body_done;
  logic                 back_taken;

  always_comb begin
    fused_kind         = '0;
    fused_count        = '0;
    fault_next_page    = 1'b0;
    fault_access       = 1'b0;
    illegal_16         = 1'b0;
    illegal_32         = 1'b0;
    illegal_48         = 1'b0;
    illegal_long       = 1'b0;
    system_csr         = 1'b0;
    system_ecall       = 1'b0;
    system_ebreak      = 1'b0;
    system_mret        = 1'b0;
    system_sret        = 1'b0;
    system_wfi         = 1'b0;
    system_fence_i     = 1'b0;
    system_sfence      = 1'b0;
    lmul_seen          = '0;
    lmul_fractional    = 1'b0;
    masked_fma_1       = 1'b0;
    masked_fma_8       = 1'b0;
    masked_wide_half   = 1'b0;
    sp_sync            = 1'b0;
    fma_pending        = fma_pending_q;
    wide_pending       = wide_pending_q;
    call               = 1'b0;
    vset_then_taken    = 1'b0;
    vsetvl_waiting     = 1'b0;
    straddle_first     = (rename_uop_i[0].uop.offset == CarriedOffset)
                         || ((rename_uop_i[0].uop.offset == LastParcel) && rename_uop_i[0].uop.len32);
    loop_head          = '0;
    loop_three_windows = 1'b0;
    loop_head_low      = '0;
    vsetvl_seen        = 1'b0;
    vsetvli_seen       = 1'b0;
    jump_taken         = 1'b0;
    fault_page_hole    = 1'b0;
    fault_access_zero  = 1'b0;
    fault_access_pc    = 1'b0;
    fault_access_next  = 1'b0;
    bank_jump          = 1'b0;
    vector_uop_seen    = 1'b0;
    vector_vtype       = '0;
    back_three_windows = 1'b0;
    back_target        = '0;
    body_run           = body_taken_q;
    body_done          = '0;
    back_taken         = 1'b0;

    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (rename_valid_i[slot]) begin
        automatic uop_t        uop    = rename_uop_i[slot].uop;
        automatic logic [2:0]  lmul   = rename_uop_i[slot].vstate.vtype.vlmul;
        automatic logic [63:0] pc     = rename_uop_i[slot].pc;
        automatic logic [63:0] target = rename_uop_i[slot].pred_target;
        automatic logic        vector = (uop.cls == CLS_VALU) || (uop.cls == CLS_VMEM);
        automatic logic        fma    = (uop.cls == CLS_VALU)
                                        && ((uop.op[8:6] == FunctFloatVV) || (uop.op[8:6] == FunctFloatVF));

        if ((uop.cls == CLS_VSET) && (uop.op == OP_VSETVL)) vsetvl_waiting = 1'b1;
        if ((uop.cls == CLS_VSET) && (uop.op == OP_VSETVL)) vsetvl_seen = 1'b1;
        if ((uop.cls == CLS_VSET) && (uop.op inside {OP_VSETVLI, OP_VSETIVLI})) vsetvli_seen = 1'b1;

        // Fusion and stack syncs
        fused_kind[uop.fuse] = 1'b1;
        if (uop.fuse != FUSE_NONE) fused_count++;
        if ((uop.cls == CLS_ALU) && (uop.op == OP_SP_SYNC)) sp_sync = 1'b1;

        // Faults
        if (uop.cls == CLS_FAULT) begin
          if (uop.tval_sel == TVAL_NEXT_PAGE) fault_next_page = 1'b1;
          if (uop.op == OP_FAULT_FETCH_ACCESS) fault_access = 1'b1;
          if ((uop.op == OP_FAULT_FETCH_PAGE) && (pc == Sv48Hole)) fault_page_hole = 1'b1;
          if ((uop.op == OP_FAULT_FETCH_ACCESS) && (pc == '0)) fault_access_zero = 1'b1;
          if ((uop.op == OP_FAULT_FETCH_ACCESS) && (uop.tval_sel == TVAL_PC)
              && (pc[WindowLsb-1:1] == ParcelWidth'(Parcels - 1))) begin
            fault_access_pc = 1'b1;
          end
          if ((uop.op == OP_FAULT_FETCH_ACCESS) && (uop.tval_sel == TVAL_NEXT_PAGE)) fault_access_next = 1'b1;
          if (uop.op == OP_FAULT_ILLEGAL && uop.tval_sel == TVAL_ENCODING) begin
            if (uop.imm[1:0] != 2'b11) illegal_16 = 1'b1;
            else if (uop.imm[4:2] != 3'b111) illegal_32 = 1'b1;
            else if (uop.imm[5] == 1'b0) illegal_48 = 1'b1;
            else illegal_long = 1'b1;
          end
        end

        // Sequencer ROM
        if (uop.cls == CLS_SYSTEM) begin
          if (uop.op inside {OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_CSRRWI, OP_CSRRSI, OP_CSRRCI}) system_csr = 1'b1;
          if (uop.op == OP_ECALL) system_ecall = 1'b1;
          if (uop.op == OP_EBREAK) system_ebreak = 1'b1;
          if (uop.op == OP_MRET) system_mret = 1'b1;
          if (uop.op == OP_SRET) system_sret = 1'b1;
          if (uop.op == OP_WFI) system_wfi = 1'b1;
          if (uop.op == OP_FENCE_I) system_fence_i = 1'b1;
          if (uop.op == OP_SFENCE_VMA) system_sfence = 1'b1;
        end

        // Vector grouping
        if (vector) begin
          if (lmul == Lmul1) lmul_seen[0] = 1'b1;
          if (lmul == Lmul2) lmul_seen[1] = 1'b1;
          if (lmul == Lmul4) lmul_seen[2] = 1'b1;
          if (lmul == Lmul8) lmul_seen[3] = 1'b1;
          if (lmul[2]) lmul_fractional = 1'b1;
        end
        // A masked multiply-add is cracked into an unmasked compute and a merge
        if (fma && ((uop.op[5:2] == FunctFma) || (uop.op[5:2] == FunctFmacc))) fma_pending = 1'b1;
        if (fma && (uop.op[5:2] == FunctWideFma)) wide_pending = 1'b1;
        if ((uop.cls == CLS_VALU) && (uop.op == OP_VSEQ_MERGE)) begin
          if (fma_pending && (lmul == Lmul1)) masked_fma_1 = 1'b1;
          if (fma_pending && (lmul == Lmul8)) masked_fma_8 = 1'b1;
          if (wide_pending && (lmul == LmulHalf)) masked_wide_half = 1'b1;
        end
        if (uop.last) begin
          fma_pending  = 1'b0;
          wide_pending = 1'b0;
        end

        // Control flow
        if (uop.cf inside {CF_CALL, CF_IND_CALL}) call = 1'b1;
        if ((uop.cf == CF_JUMP) && rename_uop_i[slot].pred_taken) jump_taken = 1'b1;
        if ((slot > 0) && rename_valid_i[slot] && rename_uop_i[slot].pred_taken
            && (rename_uop_i[slot - 1].uop.cls == CLS_VSET)) begin
          vset_then_taken = 1'b1;
        end
        if (rename_uop_i[slot].pred_taken && (target < pc)) begin
          if (target[WindowLsb-1:0] == 5'd20) loop_head[0] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd24) loop_head[1] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd28) loop_head[2] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd0) loop_head_low[0] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd4) loop_head_low[1] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd8) loop_head_low[2] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd12) loop_head_low[3] = 1'b1;
          if (target[WindowLsb-1:0] == 5'd16) loop_head_low[4] = 1'b1;
          if ((pc >> WindowLsb) - (target >> WindowLsb) == 64'd2) loop_three_windows = 1'b1;
          if (((pc >> WindowLsb) - (target >> WindowLsb) == 64'd2) && (target[WindowLsb-1:0] == '0)) begin
            back_three_windows = 1'b1;
            back_target        = target;
          end
        end

        // Windows of one tag bank, predicted-taken uops and vector vtypes
        if (rename_uop_i[slot].pred_taken) begin
          if (body_run != '1) body_run++;
          if (target < pc) begin
            back_taken = 1'b1;
            body_done  = body_run;
            body_run   = '0;
          end
          if (((pc >> WindowLsb) != (target >> WindowLsb))
              && (pc[WindowLsb+:TagBankBits] == target[WindowLsb+:TagBankBits])) begin
            bank_jump = 1'b1;
          end
        end
        if (vector) begin
          vector_uop_seen = 1'b1;
          vector_vtype    = rename_uop_i[slot].vstate.vtype;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------

  // Program counters and lines already delivered, and state of the bursts
  // and walks in flight
  bit              pc_seen        [logic [63:0]];
  bit              line_killed    [line_addr_t];
  longint unsigned line_delivered [line_addr_t];
  asid_t           uc_pc_asid     [logic [63:0]];
  asid_t           pc_asid        [logic [63:0]];
  bit              uc_line        [line_addr_t];
  bit              fused_second   [logic [63:0]];
  longint unsigned legacy_line    [line_addr_t];

  longint unsigned cycle_q;
  logic [CfgDataWidth-1:0] disable_q;
  logic [MissBuffers-1:0]  burst_busy_q;
  line_addr_t              burst_line_q   [MissBuffers];
  logic [1:0]              burst_beats_q  [MissBuffers];
  logic [MissBuffers-1:0]  burst_error_q;
  logic                    walk_busy_q;
  logic                    after_resolve_q;
  logic                    first_transfer_q;
  logic [2:0]              warm_redirects_q;
  logic [2:0]              uc_redirects_q;
  logic [2:0]              fused_in_loop_q;
  asid_t                   asid_q;
  logic [2:0]              asid_switches_q;
  logic                    sync_since_redirect_q;
  longint unsigned         refetch_cycle_q;
  logic [RaceLast:RaceFirst] race_offsets_q;
  logic [4:0]              loop_recent_q;
  logic                    redirect_ready_seen_q;
  logic                    inval_ready_seen_q;
  logic                    uc_seen_q;
  logic                    vsetvl_open_q;
  logic                    vsetvli_behind_q;
  logic                    vtype_returned_q;
  vtype_t                  last_vtype_q;
  logic [3:0]              lmul_all_q;
  logic [2**VsetTagWidth-1:0] tag_returned_q;
  logic [5:0]              decode_redirect_recent_q;

  // Uop-cache deliveries by PC and window, and loop bodies
  bit              uc_pc          [logic [63:0]];
  parcel_t         uc_taken_end   [logic [63:0]];
  bit              uc_start_zero  [logic [63:0]];
  bit              uc_window      [logic [63:0]];
  int unsigned     head_passes    [logic [63:0]];

  logic [63:0]             back_head_q;
  logic                    back_head_valid_q;
  logic [5:0]              body_count_q;
  logic                    uc_vector_valid_q;
  vtype_t                  uc_vector_vtype_q;
  longint unsigned         inval_cycle_q;
  logic                    inval_seen_q;
  longint unsigned         csr_refetch_cycle_q;
  logic                    csr_refetch_seen_q;
  logic [SweepBefore+SweepAfter:0] sweep_offsets_q;
  logic [RenameWidth-1:0]  last_valid_q;
  rename_uop_t             last_uop_q [RenameWidth];
  logic                    uc_before_transfer_q;

  // A uop delivered by the uop cache, by PC, window, taken end and start
  function automatic void record_uc(rename_uop_t delivered);
    automatic logic [63:0] window = delivered.pc >> WindowLsb;
    uc_pc[delivered.pc] = 1'b1;
    uc_window[window]   = 1'b1;
    if (delivered.pred_taken && (delivered.uop.offset != CarriedOffset)) begin
      uc_taken_end[window] = delivered.pc[WindowLsb-1:1];
    end
    if (delivered.uop.offset == '0) uc_start_zero[window] = 1'b1;
  endfunction

  logic                    repeat_pc;
  logic                    warm_target;
  logic                    inval_line_recent;
  logic                    inval_zero_beats;
  logic                    inval_one_beat;
  logic                    request_after_kill;
  logic                    fence_old_line;
  logic                    asid_alias;
  logic                    uc_line_request;
  logic                    uc_now;
  logic                    asid_alias_legacy;
  logic                    split_pair;
  logic                    fence_fill_line_uc;
  logic                    fence_burst_line;
  logic                    inval_last_beat;
  logic                    uc_shortened;
  logic                    uc_past_short_end;
  logic                    straddle_start_zero;
  logic                    cold_head;
  logic                    fence_target_cached;
  logic                    csr_refetch_fire;
  logic [SweepBefore+SweepAfter:0] sweep_offsets;

  assign uc_now           = events_i.uops_uop_cache != '0;
  assign csr_refetch_fire = redirect_fire && (redirect_i.kind == RDR_CSR_REFETCH);

  // Uop-cache deliveries against earlier ones of the same window
  always_comb begin
    uc_shortened          = 1'b0;
    uc_past_short_end     = 1'b0;
    straddle_start_zero = 1'b0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (transfer && rename_valid_i[slot]) begin
        automatic logic [63:0] pc     = rename_uop_i[slot].pc;
        automatic logic [63:0] next   = pc + (rename_uop_i[slot].uop.len32 ? 64'd4 : 64'd2);
        automatic logic [63:0] window = pc >> WindowLsb;
        if (rename_uop_i[slot].pred_taken && ((next >> WindowLsb) == window) && uc_pc.exists(next)) begin
          uc_shortened = 1'b1;
        end
        if ((rename_uop_i[slot].uop.offset != CarriedOffset) && uc_taken_end.exists(window)
            && (pc[WindowLsb-1:1] > uc_taken_end[window])) begin
          uc_past_short_end = 1'b1;
        end
        if ((rename_uop_i[slot].uop.offset == CarriedOffset) && uc_start_zero.exists((pc + 64'd2) >> WindowLsb)) begin
          straddle_start_zero = 1'b1;
        end
      end
    end
    cold_head            = transfer && back_head_valid_q && (rename_uop_i[0].pc == back_head_q)
                           && head_passes.exists(back_head_q) && (head_passes[back_head_q] < ColdPasses);
    fence_target_cached  = redirect_fire && (redirect_i.kind == RDR_FENCE_I)
                           && uc_window.exists(redirect_i.target >> WindowLsb);

    // Invalidations from three cycles before to two cycles after a CSR
    // refetch, bit 3 in the cycle of the refetch
    sweep_offsets = '0;
    if (inval_fire && csr_refetch_fire) sweep_offsets[SweepBefore] = 1'b1;
    if (inval_fire && csr_refetch_seen_q && (cycle_q - csr_refetch_cycle_q >= 1)
        && (cycle_q - csr_refetch_cycle_q <= SweepAfter)) begin
      sweep_offsets[SweepBefore + (cycle_q - csr_refetch_cycle_q)] = 1'b1;
    end
    if (csr_refetch_fire && inval_seen_q && (cycle_q - inval_cycle_q >= 1)
        && (cycle_q - inval_cycle_q <= SweepBefore)) begin
      sweep_offsets[SweepBefore - (cycle_q - inval_cycle_q)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_head_q         <= '0;
      back_head_valid_q   <= 1'b0;
      body_taken_q        <= '0;
      body_count_q        <= '0;
      uc_vector_valid_q   <= 1'b0;
      uc_vector_vtype_q   <= '0;
      inval_cycle_q       <= '0;
      inval_seen_q        <= 1'b0;
      csr_refetch_cycle_q <= '0;
      csr_refetch_seen_q  <= 1'b0;
      sweep_offsets_q     <= '0;
      last_valid_q        <= '0;
      uc_before_transfer_q <= 1'b0;
    end else begin
      if (transfer) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid_i[slot]) begin
            automatic logic [63:0] pc     = rename_uop_i[slot].pc;
            automatic logic [63:0] window = pc >> WindowLsb;
            if (head_passes.exists(pc)) head_passes[pc] = head_passes[pc] + 1;
            else head_passes[pc] = 1;
            if (uc_now) record_uc(rename_uop_i[slot]);
          end
        end
        if (back_three_windows) begin
          back_head_q       <= back_target;
          back_head_valid_q <= 1'b1;
        end
        if (back_taken) body_count_q <= body_done;
        body_taken_q <= body_run;
        if (uc_now && vector_uop_seen) begin
          uc_vector_valid_q <= 1'b1;
          uc_vector_vtype_q <= vector_vtype;
        end
      end

      // Loop heads restarted by a taken mispredict
      if (mispredict_fire && resolve_i.taken && (resolve_i.target[WindowLsb-1:0] == '0)) begin
        back_head_q       <= resolve_i.target;
        back_head_valid_q <= 1'b1;
      end

      // The event line may lag the transfer by one cycle
      if (uc_now && !uc_before_transfer_q) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (last_valid_q[slot]) record_uc(last_uop_q[slot]);
        end
      end
      last_valid_q        <= transfer ? rename_valid_i : '0;
      last_uop_q          <= rename_uop_i;
      uc_before_transfer_q <= transfer && uc_now;

      // A fence.i or sfence.vma empties the uop cache
      if (redirect_fire && (redirect_i.kind inside {RDR_FENCE_I, RDR_SFENCE_VMA})) uc_window.delete();

      if (inval_fire) begin
        inval_cycle_q <= cycle_q;
        inval_seen_q  <= 1'b1;
      end
      if (csr_refetch_fire) begin
        csr_refetch_cycle_q <= cycle_q;
        csr_refetch_seen_q  <= 1'b1;
      end
      sweep_offsets_q <= sweep_offsets_q | sweep_offsets;
    end
  end

  always_comb begin
    repeat_pc          = transfer && pc_seen.exists(rename_uop_i[0].pc);
    warm_target        = mispredict_fire && pc_seen.exists(resolve_i.target);
    inval_line_recent  = inval_fire && line_delivered.exists(inval_line_i)
                         && (cycle_q - line_delivered[inval_line_i] <= InvalWindow);
    inval_zero_beats   = 1'b0;
    inval_one_beat     = 1'b0;
    fence_old_line     = 1'b0;
    for (int id = 0; id < MissBuffers; id++) begin
      if (burst_busy_q[id] && inval_fire && (burst_line_q[id] == inval_line_i)) begin
        if (burst_beats_q[id] == 2'd0) inval_zero_beats = 1'b1;
        if (burst_beats_q[id] == 2'd1) inval_one_beat = 1'b1;
      end
      if (burst_busy_q[id] && redirect_fire && (redirect_i.kind == RDR_FENCE_I)
          && line_delivered.exists(burst_line_q[id])) begin
        fence_old_line = 1'b1;
      end
    end
    request_after_kill = ar_fire && line_killed.exists(line_of(64'(axi_ar_addr_i)));
    uc_line_request    = ar_fire && uc_line.exists(line_of(64'(axi_ar_addr_i)));
    asid_alias         = transfer && uc_now && uc_pc_asid.exists(rename_uop_i[0].pc)
                         && (uc_pc_asid[rename_uop_i[0].pc] != asid_q);
    asid_alias_legacy  = transfer && disable_q[DisableUc] && pc_asid.exists(rename_uop_i[0].pc)
                         && (pc_asid[rename_uop_i[0].pc] != asid_q);
    split_pair         = (mispredict_fire && fused_second.exists(resolve_i.target))
                         || (redirect_fire && fused_second.exists(redirect_i.target));
    fence_fill_line_uc = redirect_fire && (redirect_i.kind == RDR_FENCE_I) && !disable_q[DisableUc]
                         && legacy_line.exists(line_of(redirect_i.target))
                         && (cycle_q - legacy_line[line_of(redirect_i.target)] <= FillRecent);
    fence_burst_line   = redirect_fire && (redirect_i.kind == RDR_FENCE_I) && (burst_busy_q != '0);
    inval_last_beat    = inval_fire && r_fire && axi_r_last_i && burst_busy_q[axi_r_id_i]
                         && (burst_line_q[axi_r_id_i] == inval_line_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q               <= '0;
      fma_pending_q         <= 1'b0;
      wide_pending_q        <= 1'b0;
      disable_q             <= '0;
      burst_busy_q          <= '0;
      burst_error_q         <= '0;
      walk_busy_q           <= 1'b0;
      after_resolve_q       <= 1'b0;
      first_transfer_q      <= 1'b0;
      warm_redirects_q      <= '0;
      uc_redirects_q        <= '0;
      fused_in_loop_q       <= '0;
      asid_q                <= '0;
      asid_switches_q       <= '0;
      sync_since_redirect_q <= 1'b0;
      refetch_cycle_q       <= '0;
      race_offsets_q        <= '0;
      loop_recent_q         <= '0;
      redirect_ready_seen_q <= 1'b0;
      inval_ready_seen_q    <= 1'b0;
      uc_seen_q             <= 1'b0;
      vsetvl_open_q         <= 1'b0;
      vsetvli_behind_q      <= 1'b0;
      vtype_returned_q      <= 1'b0;
      last_vtype_q          <= '0;
      lmul_all_q            <= '0;
      tag_returned_q        <= '0;
      decode_redirect_recent_q <= '0;
      for (int id = 0; id < MissBuffers; id++) begin
        burst_line_q[id]  <= '0;
        burst_beats_q[id] <= '0;
      end
    end else begin
      cycle_q               <= cycle_q + 1;
      redirect_ready_seen_q <= redirect_ready_seen_q || redirect_ready_i;
      inval_ready_seen_q    <= inval_ready_seen_q || inval_ready_i;

      // Configuration
      if (cfg_disable_write) disable_q <= cfg_wdata_i;

      // Delivered code
      if (transfer) begin
        fma_pending_q  <= fma_pending;
        wide_pending_q <= wide_pending;
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid_i[slot]) begin
            automatic uop_t uop = rename_uop_i[slot].uop;
            pc_seen[rename_uop_i[slot].pc] = 1'b1;
            line_delivered[line_of(rename_uop_i[slot].pc)] = cycle_q;
            pc_asid[rename_uop_i[slot].pc] = asid_q;
            if (uop.fuse != FUSE_NONE) begin
              fused_second[rename_uop_i[slot].pc + 64'(2 * (int'(uop.offset2) - int'(uop.offset)))] = 1'b1;
            end
          end
        end
        lmul_all_q <= lmul_all_q | lmul_seen;
        if (vsetvl_seen) vsetvl_open_q <= 1'b1;
        if (vsetvli_seen && vsetvl_open_q) vsetvli_behind_q <= 1'b1;
        if (uc_now) begin
          uc_pc_asid[rename_uop_i[0].pc] = asid_q;
          uc_line[line_of(rename_uop_i[0].pc)] = 1'b1;
        end
      end

      // Legacy lines are sampled a cycle late, with the source counts
      if (events_i.uops_decoder != '0) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid_i[slot]) legacy_line[line_of(rename_uop_i[slot].pc)] = cycle_q;
        end
      end
      if (uc_now) uc_seen_q <= 1'b1;

      // Vtype returns
      if (resolve_fire && (resolve_i.kind == RES_VTYPE)) begin
        vsetvl_open_q    <= 1'b0;
        vsetvli_behind_q <= 1'b0;
        vtype_returned_q <= 1'b1;
        last_vtype_q     <= resolve_i.vstate.vtype;
        tag_returned_q[resolve_i.vstate.tag] <= 1'b1;
      end
      decode_redirect_recent_q <= events_i.decode_redirect ? 6'(FillRecent)
                                  : ((decode_redirect_recent_q != '0) ? decode_redirect_recent_q - 1 : '0);

      // Redirect order
      if (mispredict_fire) after_resolve_q <= 1'b1;
      else if (transfer) after_resolve_q <= 1'b0;
      first_transfer_q <= transfer && after_resolve_q;
      if (warm_target && (warm_redirects_q != '1)) warm_redirects_q <= warm_redirects_q + 1;
      if (((transfer && after_resolve_q) || first_transfer_q) && uc_now && (uc_redirects_q != '1)) begin
        uc_redirects_q <= uc_redirects_q + 1;
      end

      // Fused uops between loop heads
      if (transfer) begin
        if (loop_head[0]) fused_in_loop_q <= fused_count;
        else if (fused_in_loop_q + fused_count <= 3'd7) fused_in_loop_q <= fused_in_loop_q + fused_count;
      end

      // Address spaces
      if (redirect_fire) begin
        sync_since_redirect_q <= 1'b0;
        if (redirect_i.kind == RDR_SFENCE_VMA) begin
          asid_switches_q <= '0;
        end else if ((redirect_i.satp.asid != asid_q) && (asid_switches_q != '1)) begin
          asid_switches_q <= asid_switches_q + 1;
        end
        asid_q <= redirect_i.satp.asid;
        if (redirect_i.kind == RDR_FENCE_I) uc_line.delete();
        if (redirect_i.kind inside {RDR_REFETCH, RDR_CSR_REFETCH}) refetch_cycle_q <= cycle_q;
      end else if (transfer && sp_sync) begin
        sync_since_redirect_q <= 1'b1;
      end

      // Invalidations after a refetch
      if (inval_fire && (cycle_q - refetch_cycle_q >= RaceFirst) && (cycle_q - refetch_cycle_q <= RaceLast)) begin
        race_offsets_q[cycle_q - refetch_cycle_q] <= 1'b1;
      end

      // Loop replay
      loop_recent_q <= (events_i.uops_loop != '0) ? 5'(LoopRecent) : ((loop_recent_q != '0) ? loop_recent_q - 1 : '0);

      // Bursts and walks
      if (inval_fire) begin
        uc_line.delete(inval_line_i);
        for (int id = 0; id < MissBuffers; id++) begin
          if (burst_busy_q[id] && (burst_line_q[id] == inval_line_i)) line_killed[inval_line_i] = 1'b1;
        end
      end
      if (r_fire) begin
        burst_beats_q[axi_r_id_i] <= burst_beats_q[axi_r_id_i] + 1;
        burst_error_q[axi_r_id_i] <= (axi_r_resp_i == RespSlverr);
        if (axi_r_last_i) burst_busy_q[axi_r_id_i] <= 1'b0;
      end
      if (ar_fire) begin
        burst_busy_q[axi_ar_id_i]  <= 1'b1;
        burst_line_q[axi_ar_id_i]  <= line_of(64'(axi_ar_addr_i));
        burst_beats_q[axi_ar_id_i] <= '0;
      end
      if (walk_resp_fire) walk_busy_q <= 1'b0;
      if (walk_req_fire) walk_busy_q <= 1'b1;
    end
  end

  // State just before a reset, sampled on every edge
  logic            in_reset_q;
  logic            busy_walk_before_q;
  logic            busy_burst_before_q;
  logic            uc_before_q;

  always_ff @(posedge clk_i) begin
    in_reset_q          <= !rst_ni;
    busy_walk_before_q  <= walk_busy_q;
    busy_burst_before_q <= burst_busy_q != '0;
    uc_before_q         <= uc_now;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Fetch and latency
  SecondPassIcache_C: cover property (repeat_pc && disable_q[DisableUc] ##[0:1] (events_i.uops_decoder != '0));
  WarmRedirects_C: cover property (warm_target && (warm_redirects_q == 3'd3));
  StraddlingFirst_C: cover property (transfer && after_resolve_q && straddle_first);
  UopCacheRedirects_C: cover property (uc_now && first_transfer_q && (uc_redirects_q == 3'd3));
  LoopHead20_C: cover property (transfer && loop_head[0] && loop_three_windows);
  LoopHead24_C: cover property (transfer && loop_head[1] ##[0:1] uc_now);
  LoopHead28_C: cover property (transfer && loop_head[2] ##[0:1] uc_now);
  L0BtbHit_C: cover property (l0_hit_i);
  MainBtbHit_C: cover property (btb_hit_i && disable_q[DisableL0]);
  TargetLastParcel_C: cover property (mispredict_fire && (resolve_i.target[WindowLsb-1:1] == ParcelWidth'(Parcels - 1)));
  GroupHeld_C: cover property (rename_valid_i[0] && !rename_ready_i);

  // Faults and illegal codes
  TvalNextPage_C: cover property (transfer && fault_next_page);
  Illegal16_C: cover property (transfer && illegal_16);
  Illegal32_C: cover property (transfer && illegal_32);
  Illegal48_C: cover property (transfer && illegal_48);
  IllegalLong_C: cover property (transfer && illegal_long);
  SlverrBothBeats_C: cover property (r_fire && axi_r_last_i && (axi_r_resp_i == RespSlverr) && burst_error_q[axi_r_id_i]);
  AccessFault_C: cover property (transfer && fault_access);
  DataParity_C: cover property (events_i.data_parity_error);
  TagParity_C: cover property (events_i.tag_parity_error);

  // Sequencer ROM
  RomCsr_C: cover property (transfer && system_csr);
  RomEcall_C: cover property (transfer && system_ecall);
  RomEbreak_C: cover property (transfer && system_ebreak);
  RomMret_C: cover property (transfer && system_mret);
  RomSret_C: cover property (transfer && system_sret);
  RomWfi_C: cover property (transfer && system_wfi);
  RomFenceI_C: cover property (transfer && system_fence_i);
  RomSfenceVma_C: cover property (transfer && system_sfence);

  // Vector
  VtypeReturn_C: cover property (resolve_fire && (resolve_i.kind == RES_VTYPE));
  Lmul1_C: cover property (transfer && lmul_seen[0]);
  Lmul2_C: cover property (transfer && lmul_seen[1]);
  Lmul4_C: cover property (transfer && lmul_seen[2]);
  Lmul8_C: cover property (transfer && lmul_seen[3]);
  LmulFractional_C: cover property (transfer && lmul_fractional);
  MaskedFmaLmul1_C: cover property (transfer && masked_fma_1);
  MaskedFmaLmul8_C: cover property (transfer && masked_fma_8);
  MaskedWideningHalf_C: cover property (transfer && masked_wide_half);
  VsetvlAtRefetch_C: cover property (redirect_fire && (redirect_i.kind == RDR_REFETCH) && vsetvl_waiting);
  ShortenedAfterVset_C: cover property (transfer && vset_then_taken ##[0:1] uc_now);

  // Fusion and stack tracking
  FuseLuiAddi_C: cover property (transfer && fused_kind[FUSE_LUI_ADDI]);
  FuseAuipcAddi_C: cover property (transfer && fused_kind[FUSE_AUIPC_ADDI]);
  FuseAuipcJalr_C: cover property (transfer && fused_kind[FUSE_AUIPC_JALR]);
  FuseAuipcLd_C: cover property (transfer && fused_kind[FUSE_AUIPC_LD]);
  FuseSlliSrli_C: cover property (transfer && fused_kind[FUSE_SLLI_SRLI]);
  FuseSlliAdd_C: cover property (transfer && fused_kind[FUSE_SLLI_ADD]);
  FuseAddLd_C: cover property (transfer && fused_kind[FUSE_ADD_LD]);
  FourPairsLoop_C: cover property (transfer && loop_head[0] && (fused_in_loop_q + fused_count >= 3'd4));
  SpSync_C: cover property (transfer && sp_sync);
  RefetchAfterSync_C: cover property (redirect_fire && (redirect_i.kind == RDR_REFETCH) && sync_since_redirect_q);
  TrapNonzeroDelta_C: cover property (redirect_fire && (redirect_i.kind == RDR_TRAP) && (redirect_i.sp_delta != '0));
  TrapAfterSync_C: cover property (redirect_fire && (redirect_i.kind == RDR_TRAP) && sync_since_redirect_q);

  // Redirects and address spaces
  RasRepairDeep_C: cover property (ras_restore_i && (ras_restore_ptr_i >= RasPtrWidth'(RasDeep)));
  AsidSwitches_C: cover property (redirect_fire && (redirect_i.kind != RDR_SFENCE_VMA)
                                  && (redirect_i.satp.asid != asid_q) && (asid_switches_q == 3'd4));
  SfenceDuringWalk_C: cover property (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA) && walk_busy_q);
  SfenceNoOperand_C: cover property (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA)
                                     && !redirect_i.sfence_addr_valid && !redirect_i.sfence_asid_valid);
  SfenceAddress_C: cover property (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA)
                                   && redirect_i.sfence_addr_valid && !redirect_i.sfence_asid_valid);
  SfenceAsid_C: cover property (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA)
                                && !redirect_i.sfence_addr_valid && redirect_i.sfence_asid_valid);
  SfenceBoth_C: cover property (redirect_fire && (redirect_i.kind == RDR_SFENCE_VMA)
                                && redirect_i.sfence_addr_valid && redirect_i.sfence_asid_valid);

  // Invalidation and fence.i against fills
  FenceIBurst_C: cover property (redirect_fire && (redirect_i.kind == RDR_FENCE_I) && (burst_busy_q != '0));
  FenceIOldLine_C: cover property (fence_old_line);
  InvalFetchedLine_C: cover property (inval_line_recent);
  InvalBeforeBeats_C: cover property (inval_zero_beats);
  InvalBetweenBeats_C: cover property (inval_one_beat);
  RequestAfterKill_C: cover property (request_after_kill);
  InvalRaceOffsets_C: cover property (race_offsets_q == '1);

  // Reset
  RedirectFirstCycle_C: cover property (redirect_valid_i && redirect_ready_i && !redirect_ready_seen_q);
  InvalFirstCycle_C: cover property (inval_valid_i && inval_ready_i && !inval_ready_seen_q);

  // Uop cache and loop buffer
  UopCacheDelivery_C: cover property (transfer ##[0:1] uc_now);
  Bp2ThenUopCache_C: cover property (events_i.bp2_override ##[1:8] uc_now);
  FalseHitUopCacheOn_C: cover property (events_i.decode_redirect && !disable_q[DisableUc]);
  AsidAliasUopCache_C: cover property (asid_alias);
  UopCacheLineRefetch_C: cover property (uc_line_request);
  LoopReplay_C: cover property (transfer && loop_three_windows ##[0:1] (events_i.uops_loop != '0));
  LoopReplayLegacy_C: cover property ((events_i.uops_loop != '0) && disable_q[DisableUc]);
  LoopCall_C: cover property (transfer && call ##[0:1] (events_i.uops_loop != '0));
  LoopFenceI_C: cover property (redirect_fire && (redirect_i.kind == RDR_FENCE_I) && (loop_recent_q != '0));
  LoopInval_C: cover property (inval_fire && (loop_recent_q != '0));

  // Loop heads of the hot_loop_N tests, from the uop cache
  LoopHead0_C: cover property (transfer && loop_head_low[0] ##[0:1] uc_now);
  LoopHead4_C: cover property (transfer && loop_head_low[1] ##[0:1] uc_now);
  LoopHead8_C: cover property (transfer && loop_head_low[2] ##[0:1] uc_now);
  LoopHead12_C: cover property (transfer && loop_head_low[3] ##[0:1] uc_now);
  LoopHead16_C: cover property (transfer && loop_head_low[4] ##[0:1] uc_now);

  // Later top-level tests
  UcDataParity_C: cover property (events_i.data_parity_error && !disable_q[DisableUc] && uc_seen_q);
  UcTagParity_C: cover property (events_i.tag_parity_error && !disable_q[DisableUc] && uc_seen_q);
  ReturnBehindVsetvli_C: cover property (resolve_fire && (resolve_i.kind == RES_VTYPE) && vsetvli_behind_q
                                         && !disable_q[DisableUc]);
  JumpCachedAfterLoss_C: cover property (transfer && jump_taken && (decode_redirect_recent_q != '0)
                                         && !disable_q[DisableUc] ##[0:1] uc_now);
  PageFaultSv48Hole_C: cover property (transfer && fault_page_hole);
  AccessFaultAtZero_C: cover property (transfer && fault_access_zero);
  VtypeReturnAtTrap_C: cover property (resolve_fire && (resolve_i.kind == RES_VTYPE)
                                       && redirect_fire && (redirect_i.kind == RDR_TRAP));
  VsetvlKeeps_C: cover property (resolve_fire && (resolve_i.kind == RES_VTYPE) && vtype_returned_q
                                 && (resolve_i.vstate.vtype == last_vtype_q));
  VsetvlChanges_C: cover property (resolve_fire && (resolve_i.kind == RES_VTYPE) && vtype_returned_q
                                   && (resolve_i.vstate.vtype != last_vtype_q));
  VsetvlAfterLmuls_C: cover property (transfer && vsetvl_seen && (lmul_all_q == '1));
  RestoreReturnedTag_C: cover property (mispredict_fire && resolve_i.vstate.unknown
                                        && tag_returned_q[resolve_i.vstate.tag]);
  WalkPageFault_C: cover property (walk_resp_fire && walk_resp_i.page_fault);
  WalkAccessFault_C: cover property (walk_resp_fire && walk_resp_i.access_fault);
  InvalLastBeat_C: cover property (inval_last_beat && disable_q[DisableUc]);
  InvalLastBeatUc_C: cover property (inval_last_beat && !disable_q[DisableUc]);
  AccessFaultFirstHalf_C: cover property (transfer && fault_access_pc);
  AccessFaultSecondHalf_C: cover property (transfer && fault_access_next);
  SpDisableSync_C: cover property (cfg_disable_write && cfg_wdata_i[DisableSp] && !disable_q[DisableSp]
                                   ##[1:SyncWindow] (transfer && sp_sync));

  // Top-level tests added after the list above
  UcAltEnd_C: cover property (transfer && uc_past_short_end && !disable_q[DisableUc] ##[0:1] uc_now);
  UcColdLoopHead_C: cover property (cold_head && !disable_q[DisableUc] ##[0:1] uc_now);
  UcVtypeChange_C: cover property (transfer && vector_uop_seen && uc_vector_valid_q
                                   && (vector_vtype != uc_vector_vtype_q) ##[0:1] uc_now);
  LoopManyEntries_C: cover property ((events_i.uops_loop != '0) && (body_count_q >= 6'(BodyEntries)));
  UcBankLoop_C: cover property (transfer && bank_jump && !disable_q[DisableUc] ##[0:1] uc_now);
  UcShortenedHit_C: cover property (transfer && uc_shortened && !disable_q[DisableUc] ##[0:1] uc_now);
  UcTargetSplit_C: cover property (mispredict_fire ##[1:SplitWindow] (trim_done_i && trim_split_i));
  StraddleIntoStartZero_C: cover property (transfer && straddle_start_zero && !disable_q[DisableUc]);
  JumpCachedL0Off_C: cover property (transfer && jump_taken && !disable_q[DisableUc] && disable_q[DisableL0]
                                     ##[0:1] uc_now);
  UcUnknownVtype_C: cover property (transfer && rename_uop_i[0].vstate.unknown && !disable_q[DisableUc]
                                    ##[0:1] uc_now);
  FenceITargetCached_C: cover property (fence_target_cached);
  InvalSweepOffsets_C: cover property (sweep_offsets_q == '1);

  // Corner cases of the specification, uop cache on and off
  StraddleFaultUc_C: cover property (transfer && fault_next_page && !disable_q[DisableUc]);
  StraddleFaultLegacy_C: cover property (transfer && fault_next_page && disable_q[DisableUc]);
  SplitPairUc_C: cover property (split_pair && !disable_q[DisableUc]);
  SplitPairLegacy_C: cover property (split_pair && disable_q[DisableUc]);
  FenceIFillLineUc_C: cover property (fence_fill_line_uc);
  FenceIFillLineLegacy_C: cover property (fence_burst_line && disable_q[DisableUc]);
  AsidAliasLegacy_C: cover property (asid_alias_legacy);
  RasRepairDeepUc_C: cover property (ras_restore_i && (ras_restore_ptr_i >= RasPtrWidth'(RasDeep))
                                     && !disable_q[DisableUc]);
  RasRepairDeepLegacy_C: cover property (ras_restore_i && (ras_restore_ptr_i >= RasPtrWidth'(RasDeep))
                                         && disable_q[DisableUc]);

  // Resets with work in flight, sampled at the first edge of each reset
  ResetWalkBurst_C: cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && !in_reset_q && busy_walk_before_q && busy_burst_before_q);
  ResetInDelivery_C: cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && !in_reset_q && uc_before_q);

endmodule

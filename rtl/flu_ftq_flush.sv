// ============================================================================
// flu_ftq_flush.sv
// Flush select, restart target and flush outputs
// ============================================================================

module flu_ftq_flush
  import flu_pkg::*;
  import flu_ftq_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  input  logic                         redirect_fire_i,
  input  redirect_t                    redirect_i,
  input  logic                         resolve_fire_i,
  input  resolve_t                     resolve_i,
  input  vaddr_t                       resolve_return_i,
  input  logic                         dec_redirect_valid_i,
  input  dec_redirect_t                dec_redirect_i,
  input  logic                         decode_quiet_i,
  input  logic [UpdatePorts-1:0]       update_valid_i,
  input  bp_update_t                   update_i            [UpdatePorts],

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     tail_i,
  input  ftq_live_t                    live_i,
  input  ftq_ptr_t                     tail_next_i,
  input  ftq_ptr_t                     retire_step_i,
  input  ftq_ptr_t                     decode_tail_i,
  output ftq_slot_t                    ckpt_ftq_o,
  input  bp_ckpt_t                     ckpt_i,

  // --------------------------------------------------------------------------
  // Selected flush
  // --------------------------------------------------------------------------
  output logic                         resolve_cut_o,
  output logic                         decode_cut_o,
  output logic                         src_resolve_o,
  output logic                         src_decode_o,
  output logic                         restart_take_o,
  output logic                         flush_back_o,
  output ftq_ptr_t                     restart_tail_o,
  output ftq_ptr_t                     restart_next_o,
  output vaddr_t                       restart_pc_o,
  output logic                         restart_noncanonical_o,
  output logic [UpdatePorts-1:0]       override_rank_o,
  output logic [UpdatePorts-1:0]       override_pick_o,
  output logic                         override_any_o,
  output ftq_ptr_t                     override_tail_o     [UpdatePorts],

  // --------------------------------------------------------------------------
  // Registered outputs
  // --------------------------------------------------------------------------
  output logic                         bp_restart_valid_o,
  output bp_restart_t                  bp_restart_o,
  output fetch_flush_t                 fetch_flush_o,
  output logic                         flush_all_o,
  output logic                         restore_valid_o,
  output vstate_t                      restore_vstate_o,
  output sp_delta_t                    restore_sp_delta_o,
  output ftq_ptr_t                     restore_ftq_o,
  output context_t                     context_o,
  output logic                         fence_i_o,
  output logic                         sfence_valid_o,
  output sfence_t                      sfence_o,
  output logic                         vtype_return_valid_o,
  output vset_tag_t                    vtype_return_tag_o,
  output vtype_t                       vtype_return_o,
  output logic                         decode_redirect_o,
  output logic                         backend_redirect_o
);

`include "flu_assert.svh"

  localparam logic [FtqIdxWidth:0] One = (FtqIdxWidth + 1)'(1);
  localparam logic [FtqIdxWidth:0] Two = (FtqIdxWidth + 1)'(2);

  // --------------------------------------------------------------------------
  // Flush select
  // --------------------------------------------------------------------------

  logic                    resolve_cut;
  logic                    decode_cut;
  logic                    src_redirect;
  logic                    src_resolve;
  logic                    src_decode;
  logic                    restart_take;
  logic                    flush_back;
  logic [UpdatePorts-1:0]  override_live;
  logic [UpdatePorts-1:0]  override_rank;
  logic [UpdatePorts-1:0]  override_pick;
  logic                    override_any;
  ftq_ptr_t                override_tail  [UpdatePorts];
  ftq_ptr_t                restart_tail;

  assign resolve_cut = resolve_fire_i && (resolve_i.kind == RES_MISPREDICT)
                       && ftq_live(live_i, resolve_i.ftq);
  assign decode_cut  = dec_redirect_valid_i && !decode_quiet_i
                       && ftq_live(live_i, dec_redirect_i.ftq);

  // Back-end and decode sources
  assign src_redirect = redirect_fire_i;
  assign src_resolve  = resolve_cut && !redirect_fire_i;
  assign src_decode   = decode_cut && !resolve_cut && !redirect_fire_i;
  assign restart_take = redirect_fire_i || resolve_cut || decode_cut;
  assign flush_back   = redirect_fire_i || resolve_cut;

  // The predictor's overrides arrive last, so each one's new tail and its
  // effects are formed in parallel and a one-hot pick selects them at the end.
  // BP2 wins over BP1, and the BP2 windows in order. The rank leaves out the
  // back-end and decode sources, for the fetch requests, where a restart
  // wins anyway.
  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override
    assign override_live[port] = update_valid_i[port] && update_i[port].overrides
                                 && ftq_live(live_i, update_i[port].ftq);
    assign override_tail[port] = ftq_inc(update_i[port].ftq, One);
  end

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    for (int port = 1; port < UpdatePorts; port++) begin
      override_rank[port] = override_live[port] && !earlier;
      earlier             = earlier || override_live[port];
    end
    override_rank[0] = override_live[0] && !earlier;
  end

  assign override_pick = override_rank & {UpdatePorts{!restart_take}};
  assign override_any  = |override_pick;

  assign resolve_cut_o   = resolve_cut;
  assign decode_cut_o    = decode_cut;
  assign src_resolve_o   = src_resolve;
  assign src_decode_o    = src_decode;
  assign restart_take_o  = restart_take;
  assign flush_back_o    = flush_back;
  assign override_rank_o = override_rank;
  assign override_pick_o = override_pick;
  assign override_any_o  = override_any;
  assign override_tail_o = override_tail;

  // --------------------------------------------------------------------------
  // Restart target
  // --------------------------------------------------------------------------

  ftq_slot_t   ckpt_slot;
  ftq_slot_t   youngest;
  ftq_ptr_t    restart_next;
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
    assign override_cuts[port] = (override_tail[port] != tail_i);
  end

  assign override_drops = |(override_pick & override_cuts);

  // A trap that names no entry restarts from the youngest entry's history.
  // The restart fields leave out the predictor's overrides, which never
  // restart and arrive late. Each source's pointers and liveness are formed
  // before the select.
  assign youngest = tail_i.idx - ftq_slot_t'(1);

  always_comb begin
    if (redirect_fire_i) begin
      ckpt_slot    = redirect_i.ftq_valid ? redirect_i.ftq.idx : youngest;
      ckpt_live    = redirect_i.ftq_valid ? ftq_live(live_i, redirect_i.ftq) : (tail_i != head_i);
      restart_tail = retire_step_i;
      restart_next = ftq_inc(retire_step_i, One);
    end else if (resolve_cut) begin
      ckpt_slot    = resolve_i.ftq.idx;
      ckpt_live    = 1'b1;
      restart_tail = ftq_inc(resolve_i.ftq, One);
      restart_next = ftq_inc(resolve_i.ftq, Two);
    end else begin
      ckpt_slot    = dec_redirect_i.ftq.idx;
      ckpt_live    = ftq_live(live_i, dec_redirect_i.ftq);
      restart_tail = decode_tail_i;
      restart_next = ftq_inc(dec_redirect_i.ftq, Two);
    end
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
      restart_noncanonical = !dec_redirect_i.taken && past_hole(dec_redirect_i.target);
    end

    restart_d.pc          = restart_pc;
    restart_d.next_ftq    = restart_tail;
    restart_d.ckpt        = ckpt_live ? ckpt_i : '0;
    restart_d.apply       = !src_redirect;
    restart_d.cf          = CF_NONE;
    restart_d.taken       = 1'b0;
    restart_d.return_addr = '0;
    restart_d.stale_start = 1'b0;
    if (src_resolve) begin
      restart_d.cf          = resolve_i.cf;
      restart_d.taken       = resolve_i.taken;
      restart_d.return_addr = resolve_return_i;
    end else if (src_decode) begin
      restart_d.cf          = dec_redirect_i.cf;
      restart_d.taken       = dec_redirect_i.taken;
      restart_d.return_addr = dec_redirect_i.return_addr;
      restart_d.stale_start = dec_redirect_i.stale_start;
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

  // Decode targets have 48 bits. One that falls through to the first address
  // past the hole under the current translation has crossed it sequentially.
  function automatic logic past_hole(vaddr_t pc);
    if ((context_o.priv == PRIV_M) || (context_o.satp.mode == SATP_BARE)) begin
      return pc == '0;
    end
    return pc == {1'b1, (VaWidth - 1)'(0)};
  endfunction

  assign ckpt_ftq_o             = ckpt_slot;
  assign restart_tail_o         = restart_tail;
  assign restart_next_o         = restart_next;
  assign restart_pc_o           = restart_pc;
  assign restart_noncanonical_o = restart_noncanonical;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic          restart_valid_q;
  bp_restart_t   restart_q;
  logic          flush_all_q;
  fetch_flush_t  fetch_flush_q;
  logic          restore_valid_q;
  vstate_t       restore_vstate_q;
  sp_delta_t     restore_sp_delta_q;
  ftq_ptr_t      restore_ftq_q;
  context_t      context_q;
  logic          fence_i_q;
  logic          sfence_valid_q;
  sfence_t       sfence_q;
  logic          vtype_valid_q;
  vset_tag_t     vtype_tag_q;
  vtype_t        vtype_q;
  logic          decode_redirect_q;
  logic          backend_redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      restart_valid_q    <= restart_take;
      flush_all_q        <= flush_back;
      fetch_flush_q      <= '{
        valid: restart_take || override_drops,
        all:   restart_take,
        from:  tail_next_i
      };
      restore_valid_q    <= flush_back;
      if (src_redirect) begin
        context_q <= '{
          priv:        redirect_i.priv,
          satp:        redirect_i.satp,
          single_step: redirect_i.single_step
        };
      end
      fence_i_q          <= redirect_fire_i && (redirect_i.kind == RDR_FENCE_I);
      sfence_valid_q     <= redirect_fire_i && (redirect_i.kind == RDR_SFENCE_VMA);
      vtype_valid_q      <= resolve_fire_i && (resolve_i.kind == RES_VTYPE);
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
      restore_ftq_q      <= redirect_i.ftq_valid ? redirect_i.ftq : head_i;
    end else if (src_resolve) begin
      restore_vstate_q   <= resolve_i.vstate;
      restore_sp_delta_q <= resolve_i.sp_delta;
      restore_ftq_q      <= resolve_i.ftq;
    end
    if (redirect_fire_i && (redirect_i.kind == RDR_SFENCE_VMA)) begin
      sfence_q <= '{
        addr_valid: redirect_i.sfence_addr_valid,
        addr:       redirect_i.sfence_addr[VaWidth-1:0],
        asid_valid: redirect_i.sfence_asid_valid,
        asid:       redirect_i.sfence_asid
      };
    end
    if (resolve_fire_i && (resolve_i.kind == RES_VTYPE)) begin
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

  // Fields the flush select does not use
  logic unused_fields;

  always_comb begin
    unused_fields = ^{redirect_i.offset, resolve_i.offset, resolve_i.len32,
                      dec_redirect_i.kind, dec_redirect_i.offset, dec_redirect_i.end_parcel};
    for (int port = 0; port < UpdatePorts; port++) begin
      unused_fields = unused_fields ^ (^{update_i[port].window, update_i[port].ckpt,
                                         update_i[port].meta});
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Live mask against the pointer order
  `FLU_ASSERT(LiveResolve_A,
              resolve_fire_i
              |-> (ftq_live(live_i, resolve_i.ftq) == ftq_in_range(resolve_i.ftq, head_i, tail_i)))
  `FLU_ASSERT(LiveDecode_A,
              dec_redirect_valid_i
              |-> (ftq_live(live_i, dec_redirect_i.ftq)
                   == ftq_in_range(dec_redirect_i.ftq, head_i, tail_i)))
  `FLU_ASSERT(RestartNext_A, restart_take |-> (restart_next == ftq_inc(restart_tail, One)))

  // Flush outputs
  `FLU_ASSERT(RestoreWithFlush_A, restore_valid_o == flush_all_o)
  `FLU_ASSERT(FlushAllIsWhole_A, flush_all_o |-> (fetch_flush_o.valid && fetch_flush_o.all))
  `FLU_ASSERT(FenceWithFlush_A, (fence_i_o || sfence_valid_o) |-> flush_all_o)
  `FLU_ASSERT(RestartWithWholeFlush_A,
              bp_restart_valid_o == (fetch_flush_o.valid && fetch_flush_o.all))

  `FLU_COVER(ResolveDropped_C,
             resolve_fire_i && (resolve_i.kind == RES_MISPREDICT) && !resolve_cut)
  `FLU_COVER(RedirectWithResolve_C, redirect_fire_i && resolve_cut)
  `FLU_COVER(Bp2Override_C, |override_pick[UpdatePorts-1:1])

endmodule

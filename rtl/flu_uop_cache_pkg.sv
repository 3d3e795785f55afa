// ============================================================================
// flu_uop_cache_pkg.sv
// Uop cache sizes, port types and tag rules
// ============================================================================

package flu_uop_cache_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned UcLookupPorts = PredWindows;
  localparam int unsigned UcSlotBits = 128;
  localparam int unsigned UcRowBits = UcUopsPerWay * UcSlotBits;
  localparam int unsigned UcWindowUops = UcMaxWays * UcUopsPerWay;
  localparam int unsigned UcTagAddrWidth = WindowAddrWidth - UcSetWidth;
  localparam int unsigned UcPartWidth = $clog2(UcMaxWays);
  localparam int unsigned UcCountWidth = $clog2(UcUopsPerWay + 1);
  localparam int unsigned UcTotalWidth = $clog2(UcWindowUops + 1);
  localparam int unsigned UcReqPorts = UcMaxWays;
  localparam int unsigned UcReqCountWidth = $clog2(UcReqPorts + 1);
  localparam int unsigned UcReadLanes = UcMaxWays;
  localparam int unsigned UcBeatSlots = DeliverWidth;
  localparam int unsigned UcBeatEntries = 3;
  localparam int unsigned UcBeatEntryWidth = $clog2(UcBeatEntries);
  localparam int unsigned UcPackSlots = 64;
  localparam int unsigned UcPackWidth = $clog2(UcPackSlots + 1);
  localparam int unsigned UcPackEntries = 16;
  localparam int unsigned UcPackEntryWidth = $clog2(UcPackEntries + 1);

  typedef logic [UcSetWidth-1:0] uc_set_t;
  typedef logic [UcWayWidth-1:0] uc_way_t;
  typedef logic [UcWays-1:0] uc_way_mask_t;
  typedef logic [UcPartWidth-1:0] uc_part_t;
  typedef logic [UcCountWidth-1:0] uc_count_t;
  typedef logic [UcTotalWidth-1:0] uc_total_t;
  typedef logic [Parcels-1:0] parcel_mask_t;
  typedef logic [UcTagAddrWidth-1:0] uc_tag_addr_t;
  typedef logic [UcRowBits-1:0] uc_row_t;

  // Entry start of a window that begins with a carried-in second half
  localparam offset_t UcCarriedStart = '1;

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------

  typedef struct packed {
    priv_e      priv;
    satp_mode_e mode;
    asid_t      asid;
  } uc_ctx_t;

  // Window fields, the same in every way of one window
  typedef struct packed {
    uc_tag_addr_t addr;
    offset_t      start;
    uc_ctx_t      ctx;
    logic         global_page;
    logic         vec;
    vtype_t       entry_vtype;
    vtype_t       exit_vtype;
    parcel_t      end_parcel;
    logic         carry_out;
    parcel_mask_t cf_mask;
    parcel_mask_t jump_mask;
    parcel_mask_t iend_mask;
    ic_ref_t      ic;
    logic         carried;
    ic_ref_t      carried_ic;
    uc_part_t     last_part;
  } uc_window_t;

  typedef parcel_t [UcUopsPerWay-1:0] uc_ends_t;

  // One way: its part of the window, uop count and the instruction end of
  // each uop
  typedef struct packed {
    uc_window_t win;
    uc_part_t   part;
    uc_count_t  count;
    uc_ends_t   ends;
  } uc_tag_t;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  typedef struct packed {
    ftq_ptr_t     ftq;
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         taken;
    vstate_t      vstate;
  } uc_lookup_t;

  typedef struct packed {
    ftq_ptr_t                ftq;
    logic                    hit;
    logic                    carried;
    uc_part_t                last_part;
    uc_way_t [UcMaxWays-1:0] ways;
  } uc_lookup_resp_t;

  // Delivery request of one FTQ entry
  typedef struct packed {
    ftq_ptr_t     ftq;
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         end_final;
    logic         taken;
  } uc_req_t;

  // Entry record of a delivery beat
  typedef struct packed {
    ftq_ptr_t     ftq;
    logic         hit;
    offset_t      start;
    logic         vec;
    vtype_t       entry_vtype;
    vtype_t       exit_vtype;
    logic         carry_out;
    parcel_t      end_parcel;
    parcel_mask_t cf_mask;
    parcel_mask_t jump_mask;
    parcel_mask_t iend_mask;
    sp_delta_t    sp_net;
    logic         sp_net_abs;
  } uc_record_t;

  typedef logic [UcBeatEntryWidth-1:0] uc_beat_entry_t;

  // Delivery beat of up to three entries. Every entry with a uop or its
  // end in the beat shows its record, and record_valid marks the end.
  typedef struct packed {
    logic [UcBeatSlots-1:0]           valid;
    uop_t [UcBeatSlots-1:0]           uops;
    uc_beat_entry_t [UcBeatSlots-1:0] entry;
    logic [UcBeatSlots-1:0]           entry_end;
    sp_delta_t [UcBeatSlots-1:0]      sp_rel;
    logic [UcBeatSlots-1:0]           sp_abs;
    logic [UcBeatSlots-1:0]           sp_reset;
    logic [UcBeatEntries-1:0]         entry_valid;
    logic [UcBeatEntries-1:0]         record_valid;
    uc_record_t [UcBeatEntries-1:0]   records;
  } uc_beat_t;

  // Uops of one FTQ entry. Entry fields are valid with first, the end
  // fields with last.
  typedef struct packed {
    ftq_ptr_t                ftq;
    logic                    first;
    logic                    last;
    uc_count_t               count;
    uop_t [UcUopsPerWay-1:0] uops;
    logic [UcUopsPerWay-1:0] rom;
    logic [UcUopsPerWay-1:0] vec_returned;
    sp_delta_t [UcUopsPerWay-1:0] sp_rel;
    logic [UcUopsPerWay-1:0] sp_abs;
    logic [UcUopsPerWay-1:0] sp_reset;
    logic                    sp_wide;
    logic                    fault;
    window_addr_t            window;
    offset_t                 start;
    uc_ctx_t                 ctx;
    logic                    global_page;
    logic                    ic_valid;
    ic_ref_t                 ic;
    logic                    carried;
    ic_ref_t                 carried_ic;
    vstate_t                 entry_vstate;
    parcel_t                 end_parcel;
    logic                    carry_out;
    vstate_t                 exit_vstate;
    sp_delta_t               sp_net;
    logic                    sp_net_abs;
  } uc_fill_t;

  // Commit of a collected window into one set
  typedef struct packed {
    uc_set_t                   set;
    uc_window_t                win;
    uc_count_t [UcMaxWays-1:0] count;
    uc_ends_t [UcMaxWays-1:0]  ends;
  } uc_commit_t;

  // --------------------------------------------------------------------------
  // Internal stages
  // --------------------------------------------------------------------------

  typedef logic [$clog2(UcReqPorts)-1:0] uc_req_idx_t;

  // Delivery check of one request against the tags of its set. The match
  // mask and the ways by part are early. The range rule is applied in the
  // pack stage to the registered window fields.
  typedef struct packed {
    uc_way_mask_t              match;
    logic [UcMaxWays-1:0]      found;
    uc_way_t [UcMaxWays-1:0]   ways;
    logic                      complete;
    uc_count_t [UcMaxWays-1:0] kept;
    uc_window_t                win;
  } uc_check_t;

  // Lookup response before the range rule, as registered
  typedef struct packed {
    ftq_ptr_t                ftq;
    logic                    complete;
    logic                    carried;
    uc_way_t [UcMaxWays-1:0] ways;
    uc_part_t                last_part;
    parcel_t                 cached_end;
    parcel_mask_t            cf_mask;
    parcel_mask_t            jump_mask;
    parcel_mask_t            iend_mask;
    parcel_t                 end_parcel;
    logic                    taken;
  } uc_lookup_raw_t;

  // Window identity of the entry in the fill buffer
  typedef struct packed {
    uc_set_t      set;
    uc_tag_addr_t addr;
    offset_t      start;
    uc_ctx_t      ctx;
    logic         global_page;
  } uc_window_id_t;

  // One way read in cycle 1 and packed in cycle 2
  typedef struct packed {
    logic        valid;
    uc_way_t     way;
    uc_req_idx_t entry;
    uc_part_t    part;
  } uc_lane_t;

  // One taken request on its way to the pack stage, with the kept uops of
  // each part
  typedef struct packed {
    logic                      valid;
    ftq_ptr_t                  ftq;
    logic                      enable;
    logic                      complete;
    parcel_t                   end_parcel;
    logic                      end_final;
    logic                      taken;
    uc_count_t [UcMaxWays-1:0] kept;
    uc_window_t                win;
  } uc_read_entry_t;

  // --------------------------------------------------------------------------
  // Rules
  // --------------------------------------------------------------------------

  // Each rule reads a few fields of a whole uop, context or tag
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic uc_ctx_t uc_ctx_of(context_t ctx);
    uc_ctx_t result;
    result.priv = ctx.priv;
    result.mode = ctx.satp.mode;
    result.asid = ctx.satp.asid;
    return result;
  endfunction

  // Last parcel of the instruction, or of the second one of a fused pair
  function automatic parcel_t uc_inst_end(uop_t u);
    logic signed [OffsetWidth:0] last;
    if (u.fuse != FUSE_NONE) begin
      last = OffsetWidth'(u.offset2) + (OffsetWidth + 1)'(u.len32_2);
    end else begin
      last = OffsetWidth'(u.offset) + (OffsetWidth + 1)'(u.len32);
    end
    return (last < 0) ? '0 : parcel_t'(last);
  endfunction

  function automatic logic uc_is_vec(uop_t u);
    return (u.cls == CLS_VSET) || (u.cls == CLS_VALU) || (u.cls == CLS_VMEM);
  endfunction

  function automatic logic uc_is_jump(uop_t u);
    return (u.cf == CF_JUMP) || (u.cf == CF_CALL);
  endfunction

  function automatic logic uc_sets_vtype(uop_t u);
    return (u.cls == CLS_VSET) && ((u.op == OP_VSETVLI) || (u.op == OP_VSETIVLI));
  endfunction

  // A vsetvl needs a vtype tag from the sequencer, so it is never cached
  function automatic logic uc_is_vsetvl(uop_t u);
    return (u.cls == CLS_VSET) && (u.op == OP_VSETVL);
  endfunction

  // vtype written by vsetvli or vsetivli, vill for a reserved setting
  function automatic vtype_t uc_vtype_of(uop_t u);
    vtype_t       vtype;
    logic   [2:0] vlmul;
    logic   [2:0] vsew;
    logic         illegal;

    vlmul   = u.imm[2:0];
    vsew    = u.imm[5:3];
    illegal = (vsew[2] == 1'b1) || (vlmul == 3'b100);
    if ((u.op == OP_VSETVLI) && (u.imm[10:8] != 3'b000)) begin
      illegal = 1'b1;
    end

    // Fractional LMUL needs SEW <= ELEN * LMUL
    if ((vlmul == 3'b101) && (vsew > 3'd0)) begin
      illegal = 1'b1;
    end
    if ((vlmul == 3'b110) && (vsew > 3'd1)) begin
      illegal = 1'b1;
    end
    if ((vlmul == 3'b111) && (vsew > 3'd2)) begin
      illegal = 1'b1;
    end

    vtype = '0;
    if (illegal) begin
      vtype.vill = 1'b1;
    end else begin
      vtype.vma   = u.imm[7];
      vtype.vta   = u.imm[6];
      vtype.vsew  = vsew;
      vtype.vlmul = vlmul;
    end
    return vtype;
  endfunction

  // Window, entry parcel and context
  function automatic logic uc_same_window(uc_window_t way, uc_tag_addr_t addr, offset_t start,
                                          uc_ctx_t ctx, logic global_page);
    return (way.addr == addr) && (way.start == start) && (way.ctx.priv == ctx.priv) &&
        (way.ctx.mode == ctx.mode) && (way.global_page || global_page || (way.ctx.asid == ctx.asid));
  endfunction

  // Entry end in_range the cached range, on an instruction end, with every
  // control transfer up to it predicted
  function automatic logic uc_range_hit(uc_window_t way, parcel_t end_parcel, logic taken);
    parcel_mask_t upto;
    parcel_mask_t at_end;
    logic         in_range;

    for (int parcel = 0; parcel < Parcels; parcel++) begin
      upto[parcel]   = (parcel_t'(parcel) <= end_parcel);
      at_end[parcel] = (parcel_t'(parcel) == end_parcel);
    end

    in_range = (end_parcel == way.end_parcel) ||
        ((end_parcel < way.end_parcel) && ((way.iend_mask & at_end) != '0));
    if (taken && ((way.cf_mask & at_end) == '0)) begin
      in_range = 1'b0;
    end
    if ((way.jump_mask & upto & ~(taken ? at_end : '0)) != '0) begin
      in_range = 1'b0;
    end
    return in_range;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

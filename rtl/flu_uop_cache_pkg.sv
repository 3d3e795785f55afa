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
  localparam int unsigned UcUopBits = $bits(uop_t);
  localparam int unsigned UcDescBits = 256;
  localparam int unsigned UcRowBits = UcUopsPerWay * UcSlotBits + UcDescBits;
  localparam int unsigned UcDescLsb = UcUopsPerWay * UcSlotBits;
  localparam int unsigned UcWindowUops = UcMaxWays * UcUopsPerWay;
  // A window takes distinct ways of one set, so a set of fewer ways than
  // UcMaxWays caps the uops that a fill may commit
  localparam int unsigned UcWindowWays = (UcWays < UcMaxWays) ? UcWays : UcMaxWays;
  localparam int unsigned UcFillUops = UcWindowWays * UcUopsPerWay;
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
  localparam int unsigned UcPackSlots = 40;
  localparam int unsigned UcPackWidth = $clog2(UcPackSlots + 1);
  localparam int unsigned UcPackEntries = 16;
  localparam int unsigned UcPackEntryWidth = $clog2(UcPackEntries + 1);

  // Page table of the flop tags: recent pages with their context
  localparam int unsigned UcPages = 16;
  localparam int unsigned UcPageWidth = $clog2(UcPages);
  localparam int unsigned UcPageShift = 12 - WindowLsb;
  localparam int unsigned UcPageNumWidth = WindowAddrWidth - UcPageShift;
  localparam int unsigned UcMidWidth = UcPageShift - UcSetWidth;

  // Flop tag banks by the low set bits, one set read per bank and cycle
  localparam int unsigned UcTagBanks = (UcSets >= 8) ? 4 : 1;
  localparam int unsigned UcTagBankWidth = (UcTagBanks > 1) ? $clog2(UcTagBanks) : 1;

  typedef logic [UcSetWidth-1:0] uc_set_t;
  typedef logic [UcWayWidth-1:0] uc_way_t;
  typedef logic [UcWays-1:0] uc_way_mask_t;
  typedef logic [UcPartWidth-1:0] uc_part_t;
  typedef logic [UcCountWidth-1:0] uc_count_t;
  typedef logic [UcTotalWidth-1:0] uc_total_t;
  typedef logic [Parcels-1:0] parcel_mask_t;
  typedef logic [UcTagAddrWidth-1:0] uc_tag_addr_t;
  typedef logic [UcRowBits-1:0] uc_row_t;
  typedef logic [UcTagBankWidth-1:0] uc_tag_bank_t;
  typedef logic [IcSetWidth-1:0] uc_ic_set_t;
  typedef logic [IcWayWidth-1:0] uc_ic_way_t;
  typedef logic [UcPageWidth-1:0] uc_page_idx_t;
  typedef logic [UcPages-1:0] uc_page_mask_t;
  typedef logic [UcPageNumWidth-1:0] uc_page_num_t;
  typedef logic [UcMidWidth-1:0] uc_mid_t;

  // Entry start of a window that begins with a carried-in second half
  localparam offset_t UcCarriedStart = '1;

  // --------------------------------------------------------------------------
  // Tags and data rows
  // --------------------------------------------------------------------------

  typedef struct packed {
    priv_e      priv;
    satp_mode_e mode;
    asid_t      asid;
  } uc_ctx_t;

  // Full tag of a committed window
  typedef struct packed {
    uc_tag_addr_t addr;
    offset_t      start;
    uc_ctx_t      ctx;
    logic         global_page;
    logic         vec;
    vtype_t       entry_vtype;
    parcel_t      end_parcel;
    logic         carry_out;
    uc_part_t     part;
    uc_part_t     last_part;
    uc_count_t    count;
    uc_ic_way_t   ic_way;
    logic         carried;
    uc_ic_way_t   carried_way;
  } uc_tag_t;

  // Page table entry: the window address bits above the 4 KiB page offset,
  // with the context and the global bit of the page
  typedef struct packed {
    uc_page_num_t num;
    uc_ctx_t      ctx;
    logic         global_page;
  } uc_page_t;

  // Flop tag of one way. The page number and the context are held in the
  // page table, and the way keeps the index of its entry and the address
  // bits between the set index and the page number. The I-cache sets of the
  // references are implied by the window address, so only their ways are
  // kept.
  typedef struct packed {
    uc_page_idx_t page;
    uc_mid_t      mid;
    offset_t      start;
    logic         vec;
    vtype_t       entry_vtype;
    parcel_t      end_parcel;
    logic         carry_out;
    uc_part_t     part;
    uc_part_t     last_part;
    uc_count_t    count;
    uc_ic_way_t   ic_way;
    logic         carried;
    uc_ic_way_t   carried_way;
  } uc_way_tag_t;

  // Window description written in the data row of every way of the window,
  // above the eight uop slots, with the stack deltas of the way's own uops.
  // Each slot holds its uop and, in the bits above it, the last parcel of
  // the uop's instruction.
  typedef struct packed {
    parcel_mask_t                 cf_mask;
    parcel_mask_t                 jump_mask;
    parcel_mask_t                 iend_mask;
    vtype_t                       exit_vtype;
    sp_delta_t                    sp_net;
    logic                         sp_net_abs;
    sp_delta_t [UcUopsPerWay-1:0] sp_rel;
    logic [UcUopsPerWay-1:0]      sp_abs;
    logic [UcUopsPerWay-1:0]      sp_reset;
  } uc_desc_t;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  typedef struct packed {
    ftq_ptr_t     ftq;
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         taken;
  } uc_lookup_t;

  typedef struct packed {
    ftq_ptr_t                ftq;
    logic                    hit;
    logic                    carried;
    uc_part_t                last_part;
    uc_way_t [UcMaxWays-1:0] ways;
  } uc_lookup_resp_t;

  // Delivery request of one FTQ entry. With now set, the entry has no
  // lookup record, and the lookup port of the same index compares the
  // request's window in the request cycle instead of its own lookup.
  typedef struct packed {
    ftq_ptr_t     ftq;
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         end_final;
    logic         taken;
    logic         now;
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

  // --------------------------------------------------------------------------
  // Internal stages
  // --------------------------------------------------------------------------

  typedef logic [$clog2(UcReqPorts)-1:0] uc_req_idx_t;

  // Lookup record of one FTQ entry: the ways of the window by part with
  // their uop counts, and what the delivery check and the pack need
  typedef struct packed {
    logic                      hit;
    uc_set_t                   set;
    offset_t                   start;
    uc_part_t                  last_part;
    uc_way_t [UcMaxWays-1:0]   ways;
    uc_count_t [UcMaxWays-1:0] counts;
    ic_ref_t                   ic;
    logic                      carried;
    ic_ref_t                   carried_ic;
    logic                      vec;
    vtype_t                    entry_vtype;
    parcel_t                   end_parcel;
    logic                      carry_out;
  } uc_rec_t;

  // Events that fail records, registered one cycle after they happen
  typedef struct packed {
    logic         bcast;
    ic_ref_t      bcast_ref;
    logic         commit;
    uc_set_t      commit_set;
    uc_way_mask_t commit_ways;
    logic         clear;
    logic         ctx_change;
  } uc_kill_t;

  // Commit of a collected window into one set. Part and count of each way
  // are filled in by the tags.
  typedef struct packed {
    uc_set_t                   set;
    uc_tag_t                   tag;
    uc_count_t [UcMaxWays-1:0] count;
  } uc_commit_t;

  // Window of the entry in the fill buffer, for the same-window compare
  typedef struct packed {
    uc_set_t      set;
    uc_tag_addr_t addr;
    offset_t      start;
    uc_ctx_t      ctx;
    logic         global_page;
    logic         vec;
    vtype_t       entry_vtype;
    parcel_t      end_parcel;
    logic         carry_out;
  } uc_window_id_t;

  // Cycle-1 check of one request: the ways it reads by part, with the
  // record and the parts of the check that need no data
  typedef struct packed {
    uc_way_mask_t         match;
    logic [UcMaxWays-1:0] found;
    logic                 ok;
    logic                 short_end;
    parcel_t              end_parcel;
    logic                 taken;
    logic                 taken_cf;
    uc_rec_t              rec;
  } uc_check_t;

  // One way read in cycle 1 and packed in cycle 2
  typedef struct packed {
    logic        valid;
    uc_way_t     way;
    uc_req_idx_t entry;
    uc_part_t    part;
  } uc_lane_t;

  // One taken request on its way to the pack stage
  typedef struct packed {
    logic     valid;
    ftq_ptr_t ftq;
    logic     enable;
    logic     now;
    logic     ok;
    logic     short_end;
    parcel_t  end_parcel;
    logic     taken;
    logic     taken_cf;
    uc_rec_t  rec;
  } uc_read_entry_t;

  // Fusion disable bits, one per fuse_kind_e value after FUSE_NONE
  localparam int unsigned UcFusePairs = 7;

  typedef logic [UcFusePairs-1:0] uc_fuse_off_t;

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

  // A fused pair whose fusion is off
  function automatic logic uc_fuse_off(uop_t u, uc_fuse_off_t off);
    logic [UcFusePairs:0] by_kind;
    by_kind = {off, 1'b0};
    return by_kind[u.fuse];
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
    if ((u.op == OP_VSETIVLI) && (u.imm[9:8] != 2'b00)) begin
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
  function automatic logic uc_same_window(uc_tag_t way, uc_tag_addr_t addr, offset_t start,
                                          uc_ctx_t ctx, logic global_page);
    return (way.addr == addr) && (way.start == start) && (way.ctx.priv == ctx.priv) &&
        (way.ctx.mode == ctx.mode) && (way.global_page || global_page || (way.ctx.asid == ctx.asid));
  endfunction

  // Page number of a window, and its bits between the set index and the
  // page number
  function automatic uc_page_num_t uc_page_num(window_addr_t window);
    return window[WindowAddrWidth-1:UcPageShift];
  endfunction

  function automatic uc_mid_t uc_mid(window_addr_t window);
    return window[UcPageShift-1:UcSetWidth];
  endfunction

  // Context of a page entry against a key, with the same ASID rule as a
  // full tag
  function automatic logic uc_page_ctx_ok(uc_page_t page, uc_ctx_t ctx, logic global_page);
    return (page.ctx.priv == ctx.priv) && (page.ctx.mode == ctx.mode) &&
        (page.global_page || global_page || (page.ctx.asid == ctx.asid));
  endfunction

  // Way of a window and entry parcel, given the page entries that match the
  // key's page number and context
  function automatic logic uc_way_same(uc_way_tag_t way, uc_page_mask_t pages, uc_mid_t mid,
                                       offset_t start);
    return pages[way.page] && (way.mid == mid) && (way.start == start);
  endfunction

  // I-cache set of the line that holds a window, and of the line before it
  // for a carried-in start. A line holds two windows.
  function automatic uc_ic_set_t uc_line_set(window_addr_t window);
    return window[IcSetWidth:1];
  endfunction

  function automatic uc_ic_set_t uc_carried_set(window_addr_t window);
    logic [IcSetWidth:0] low;
    low = window[IcSetWidth:0] - 1'b1;
    return low[IcSetWidth:1];
  endfunction

  function automatic window_addr_t uc_window_of(uc_tag_addr_t addr, uc_set_t set);
    return {addr, set};
  endfunction

  function automatic uc_tag_bank_t uc_tag_bank(uc_set_t set);
    return (UcTagBanks > 1) ? uc_tag_bank_t'(set) : '0;
  endfunction

  // Mask checks on the data row: the end lies on an instruction end or is
  // the cached end, a taken end has a control transfer, and no direct jump
  // ends before the end
  function automatic logic uc_mask_hit(uc_desc_t desc, parcel_t cached_end, parcel_t end_parcel,
                                       logic taken);
    parcel_mask_t upto;
    parcel_mask_t at_end;
    logic         pass;

    for (int parcel = 0; parcel < Parcels; parcel++) begin
      upto[parcel]   = (parcel_t'(parcel) <= end_parcel);
      at_end[parcel] = (parcel_t'(parcel) == end_parcel);
    end

    pass = (end_parcel == cached_end) || ((desc.iend_mask & at_end) != '0);
    if (taken && ((desc.cf_mask & at_end) == '0)) begin
      pass = 1'b0;
    end
    if ((desc.jump_mask & upto & ~(taken ? at_end : '0)) != '0) begin
      pass = 1'b0;
    end
    return pass;
  endfunction

  // A record of an entry without uops, whose row only repeats what the
  // record gives
  function automatic logic uc_rec_empty(uc_rec_t rec);
    return (rec.last_part == '0) && (rec.counts[0] == '0);
  endfunction

  // Ways of a record, parts 0 to last_part
  function automatic uc_way_mask_t uc_rec_ways(uc_rec_t rec);
    uc_way_mask_t ways;
    ways = '0;
    for (int part = 0; part < UcMaxWays; part++) begin
      if (uc_part_t'(part) <= rec.last_part) begin
        ways[rec.ways[part]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // A broadcast of one of the record's lines, a commit into its set and
  // ways, a clear, and a context change for a record made before it
  function automatic logic uc_killed(uc_kill_t kill, uc_rec_t rec, logic by_context);
    logic hit;
    hit = kill.clear || (by_context && kill.ctx_change);
    if (kill.bcast && ((rec.ic == kill.bcast_ref) ||
                       (rec.carried && (rec.carried_ic == kill.bcast_ref)))) begin
      hit = 1'b1;
    end
    if (kill.commit && (rec.set == kill.commit_set) &&
        ((uc_rec_ways(rec) & kill.commit_ways) != '0)) begin
      hit = 1'b1;
    end
    return hit;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

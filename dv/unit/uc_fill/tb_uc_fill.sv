// ============================================================================
// tb_uc_fill.sv
// Fill former testbench with a commit-level model
// ============================================================================

module tb_uc_fill;

  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomEntries = 6000;
  localparam int Watchdog = 200;
  localparam int ProgramSlots = 256;
  localparam int MaxEntryUops = 30;
  localparam int ResolveDelay = 8;
  localparam int QueueDepth = 3;
  localparam int LastParcel = Parcels - 1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  context_t                       context_now;
  logic                           flush_all;
  logic        [ PredWindows-1:0] alloc_valid;
  ftq_ptr_t                       alloc_ftq;
  logic                           resp_fire;
  fetch_resp_t                    resp;
  logic                           carry_out_valid;
  ftq_ptr_t                       carry_out_ftq;
  ftq_mask_t                      hint_hit;
  logic                           suppress_valid;
  ftq_ptr_t                       suppress_ftq;
  logic                           evict_valid;
  ic_ref_t                        evict;
  logic                           ic_flush_all;
  logic                           fence_i;
  logic                           sfence_valid;
  logic                           take;
  logic        [DeliverWidth-1:0] group_valid;
  uq_uop_t                        group_uops      [DeliverWidth];
  logic        [DeliverWidth-1:0] group_sp;
  vstate_t                        group_vstate;
  ftq_ptr_t                       info_ptr        [           2];
  ftq_info_t                      info            [           2];
  logic                           fill_valid;
  uc_fill_t                       fill;

  flu_uc_fill_port u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .context_i        (context_now),
      .flush_all_i      (flush_all),
      .alloc_valid_i    (alloc_valid),
      .alloc_ftq_i      (alloc_ftq),
      .fetch_resp_fire_i(resp_fire),
      .fetch_resp_i     (resp),
      .carry_out_valid_i(carry_out_valid),
      .carry_out_ftq_i  (carry_out_ftq),
      .hint_hit_i       (hint_hit),
      .suppress_valid_i (suppress_valid),
      .suppress_ftq_i   (suppress_ftq),
      .ic_evict_valid_i (evict_valid),
      .ic_evict_i       (evict),
      .ic_flush_all_i   (ic_flush_all),
      .fence_i_i        (fence_i),
      .sfence_valid_i   (sfence_valid),
      .take_i           (take),
      .valid_i          (group_valid),
      .uops_i           (group_uops),
      .sp_i             (group_sp),
      .vstate_i         (group_vstate),
      .info_ptr_o       (info_ptr),
      .info_i           (info),
      .fill_valid_o     (fill_valid),
      .fill_o           (fill)
  );

  int    cycle;
  int    errors;
  string case_name;

  // Cases listed in known_failures still run and report their failures,
  // which do not fail the run. A listed case that passes fails it.
  string known_reason [string];
  int    known_hits   [string];

  task automatic load_known_failures();
    int    file;
    string line;
    file = $fopen("dv/unit/uc_fill/known_failures", "r");
    if (file == 0) return;
    while ($fgets(
        line, file
    ) > 0) begin
      int tab;
      tab = -1;
      for (int index = 0; index < line.len(); index++) begin
        if ((tab < 0) && (line[index] == "\t")) tab = index;
      end
      if ((line.len() > 0) && (line[0] != "#") && (tab > 0)) begin
        known_reason[line.substr(0, tab-1)] = line.substr(tab + 1, line.len() - 2);
        known_hits[line.substr(0, tab-1)]   = 0;
      end
    end
    $fclose(file);
  endtask

  task automatic fail(string what);
    if (known_reason.exists(case_name)) begin
      known_hits[case_name]++;
      $display("KNOWN FAILURE cycle %0d, case %s: %s", cycle, case_name, what);
      return;
    end
    errors++;
    if (errors < 20) $error("cycle %0d, case %s: %s", cycle, case_name, what);
  endtask

  task automatic report_known_failures();
    foreach (known_reason[name]) begin
      if (known_hits[name] == 0) begin
        errors++;
        $error("case %s is listed in known_failures but passed", name);
      end else begin
        $display("KNOWN FAILURE %s: %s", name, known_reason[name]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Handshake assertions
  // --------------------------------------------------------------------------

  GroupContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> (((group_valid + DeliverWidth'(1)) & group_valid) == '0))
  else $error("testbench sent a group with a gap");

  ChunkWithinWay_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_valid |-> ((fill.count <= UcUopsPerWay) &&
                                   ((fill.count != '0) ||
                                    (fill.first && fill.last && fill.carry_out))))
  else $error("chunk without uops or past a way");

  ChunkKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid |-> !$isunknown(
      {fill.ftq, fill.first, fill.last, fill.count, fill.fault}
  ))
  else $error("chunk with unknown control fields");

  // --------------------------------------------------------------------------
  // Uops
  // --------------------------------------------------------------------------

  function automatic int end_of(uop_t u);
    int last;
    if (u.fuse != FUSE_NONE) begin
      last = int'(u.offset2) + int'(u.len32_2);
    end else begin
      last = int'(u.offset) + int'(u.len32);
    end
    return (last < 0) ? 0 : last;
  endfunction

  function automatic logic is_vector(uop_t u);
    return (u.cls == CLS_VSET) || (u.cls == CLS_VALU) || (u.cls == CLS_VMEM);
  endfunction

  function automatic uc_ctx_t context_tag(context_t value);
    uc_ctx_t tag;
    tag.priv = value.priv;
    tag.mode = value.satp.mode;
    tag.asid = value.satp.asid;
    return tag;
  endfunction

  // --------------------------------------------------------------------------
  // Program of entries
  // --------------------------------------------------------------------------

  typedef struct {
    ftq_ptr_t  ftq;
    ftq_info_t info;
    uq_uop_t   uops[MaxEntryUops];
    logic      sp_mark[MaxEntryUops];
    int        count;
    vstate_t   entry_vstate;
    ic_ref_t   ic;
    ic_ref_t   next_ic;
    logic      fault;
    logic      next_line;
    logic      next_moved;
    logic      carry_out;
    logic      hint;
    logic      suppress;
    logic      returned_vtype;
    uc_ctx_t   ctx;
    // Progress at the merge and in the model
    logic      fetched;
    logic      inval;
    logic      line_lost;
    int        taken;
    logic      broken;
    logic      unformed;
    logic      room_unsure;
    logic      formed;
    int        last_formed;
    logic      complete;
    logic      resolved;
    logic      committed;
  } entry_t;

  entry_t    entry_table    [ProgramSlots];
  int        entries_made;
  int        ftq_base;
  vstate_t   program_vstate;
  ftq_info_t ftq_table      [    FtqDepth];
  int        ftq_owner      [    FtqDepth];

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      info[port] = ftq_table[info_ptr[port].idx];
    end
  end

  function automatic int slot_of(int entry);
    return entry % ProgramSlots;
  endfunction

  ic_ref_t ic_pool[4];

  // Fault switches of the next entry, set by directed cases
  typedef struct {
    int   count;
    logic carry_out;
    logic empty;
    logic next_line;
    logic next_moved;
    logic fault;
    logic hint;
    logic suppress;
    logic rom;
    logic fault_uop;
    logic vector;
    logic setvl;
    logic setters;
    logic stack;
    logic wide;
    logic late_stack;
  } shape_t;

  function automatic shape_t plain_shape(int count);
    shape_t shape;
    shape       = '{default: '0};
    shape.count = count;
    return shape;
  endfunction

  function automatic shape_t random_shape();
    shape_t shape;
    shape = plain_shape($urandom_range(1, 12));
    if ($urandom_range(0, 39) == 0) shape.count = $urandom_range(20, MaxEntryUops);
    shape.carry_out  = ($urandom_range(0, 29) == 0);
    shape.empty      = ($urandom_range(0, 39) == 0);
    shape.next_line  = ($urandom_range(0, 1) == 0);
    shape.next_moved = ($urandom_range(0, 7) == 0);
    shape.fault      = ($urandom_range(0, 29) == 0);
    shape.hint       = ($urandom_range(0, 19) == 0);
    shape.suppress   = ($urandom_range(0, 29) == 0) && (pending_suppress() < 0);
    shape.rom        = ($urandom_range(0, 29) == 0);
    shape.fault_uop  = ($urandom_range(0, 39) == 0);
    shape.vector     = ($urandom_range(0, 7) == 0);
    shape.setters    = ($urandom_range(0, 3) == 0);
    shape.stack      = ($urandom_range(0, 1) == 0);
    shape.wide       = shape.stack && ($urandom_range(0, 19) == 0);
    return shape;
  endfunction

  // One entry in program order with its uops, carrying the vtype state
  // after each uop. An entry after a carry-out starts with the straddling
  // instruction in parcel -1 of the next window. An entry without uops is
  // fetched from parcel 15 after a redirect and holds only the first half
  // of a straddling instruction.
  logic program_carry;

  task automatic make_entry(shape_t shape);
    int       slot;
    int       parcel;
    int       last_usable;
    logic     carried;
    vstate_t  state;
    entry_t   e;
    entry_t   previous;
    ftq_ptr_t ftq;
    slot     = slot_of(entries_made);
    ftq      = ftq_ptr_t'(ftq_base + entries_made);
    carried  = program_carry;
    previous = entry_table[slot_of(entries_made+ProgramSlots-1)];
    if (carried) shape.empty = 1'b0;
    if (shape.empty) begin
      shape.count     = 0;
      shape.carry_out = 1'b1;
    end
    if (shape.carry_out && (shape.count > Parcels - 3)) shape.count = Parcels - 3;
    if (carried && shape.carry_out && (shape.count < 2)) shape.count = 2;
    e                = entry_table[slot];
    e.ftq            = ftq;
    e.count          = shape.count;
    e.entry_vstate   = program_vstate;
    e.ic             = ic_pool[$urandom_range(0, 3)];
    e.next_ic        = ic_pool[$urandom_range(0, 3)];
    e.fault          = shape.fault;
    e.next_line      = shape.empty && shape.next_line;
    e.next_moved     = shape.next_moved;
    e.carry_out      = shape.carry_out;
    e.hint           = shape.hint;
    e.suppress       = shape.suppress;
    e.returned_vtype = 1'b0;
    e.fetched        = 1'b0;
    e.inval          = carried && previous.line_lost;
    e.line_lost      = 1'b0;
    e.taken          = 0;
    e.broken         = 1'b0;
    e.unformed       = 1'b0;
    e.room_unsure    = 1'b0;
    e.formed         = 1'b0;
    e.last_formed    = 0;
    e.complete       = 1'b0;
    e.resolved       = 1'b0;
    e.committed      = 1'b0;
    e.info           = '0;
    e.info.window    = window_addr_t'($urandom);
    e.info.start     = shape.empty ? offset_t'(LastParcel) : offset_t'(0);
    e.info.final_end = 1'b1;

    // Carried start in the window after the carry-out
    if (carried) begin
      e.info.window = previous.info.window + 1'b1;
      e.info.start  = offset_t'(-1);
      if (previous.next_line) begin
        e.ic = previous.next_ic;
        if (previous.next_moved) begin
          foreach (ic_pool[index]) begin
            if (ic_pool[index] != previous.next_ic) e.ic = ic_pool[index];
          end
        end
      end
    end

    // The instructions of a carry-out entry end in parcel 14, before the
    // first half of the straddling instruction
    last_usable = shape.carry_out ? LastParcel - 1 : LastParcel;
    state       = program_vstate;
    parcel      = carried ? -1 : 0;
    for (int index = 0; index < e.count; index++) begin
      uq_uop_t u;
      logic    len32;
      int      cracks;
      int      stack_form;
      u = '0;
      len32 = 1'b0;
      cracks = 1;
      if (e.count - index > last_usable - parcel) begin
        // More uops than parcels left: crack the instruction
        cracks = e.count - index;
      end else if ((parcel >= 0) && (parcel < last_usable) && ($urandom_range(0, 1) == 1)) begin
        len32 = 1'b1;
      end
      if ((cracks == 1) && (index + 1 < e.count) && ($urandom_range(0, 9) == 0)) cracks = 2;
      if (parcel < 0) len32 = 1'b1;
      if (carried && shape.carry_out && (parcel < 0) && (index + cracks == e.count)) cracks--;
      if (carried && shape.carry_out && (index + cracks == e.count) && (parcel >= 0)) begin
        parcel = last_usable - int'(len32);
      end
      // Stack forms: 1 adjusts sp, 2 loads from sp, 3 reads sp otherwise, 4
      // reads sp in the last uop of a cracked instruction only. The first
      // uop of a cracked instruction that names sp carries the sequencer's
      // mark, so the reset points do not depend on the decode groups.
      stack_form = 0;
      if (shape.stack) begin
        stack_form = $urandom_range(0, 5);
        if ((cracks > 1) && (stack_form != 0)) stack_form = ($urandom_range(0, 1) == 0) ? 3 : 4;
        if (shape.wide && (cracks == 1) && (index < 4)) stack_form = 1;
        if (stack_form > 4) stack_form = 0;
      end
      if (shape.late_stack && (index == 0) && (e.count > 2)) cracks = 1;
      if (shape.late_stack && (index == 0)) stack_form = 1;
      if (shape.late_stack && (index == 1)) begin
        cracks     = 2;
        stack_form = 4;
      end
      for (int part = 0; part < cracks; part++) begin
        u         = '0;
        u.uop.cls = CLS_ALU;
        u.uop.op  = OP_ADD;
        u.uop.imm = $urandom;
        if (stack_form == 1) begin
          u.uop.dst    = StackReg;
          u.uop.src[0] = StackReg;
          u.uop.imm    = 32'($signed(12'(shape.wide ? -2048 : $urandom_range(0, 4095))));
        end else if (stack_form == 2) begin
          u.uop.cls    = CLS_LOAD;
          u.uop.op     = OpWidth'(3);
          u.uop.dst    = '{rclass: RC_INT, idx: RegIdxWidth'(5)};
          u.uop.src[0] = StackReg;
          u.uop.imm    = 32'($signed(12'($urandom)));
        end else if ((stack_form == 3) || ((stack_form == 4) && (part == cracks - 1))) begin
          u.uop.dst    = '{rclass: RC_INT, idx: RegIdxWidth'(8)};
          u.uop.src[0] = '{rclass: RC_INT, idx: RegIdxWidth'(9)};
          u.uop.src[1] = StackReg;
        end
        u.uop.offset    = offset_t'(parcel);
        u.uop.len32     = len32;
        u.uop.crack_idx = CrackWidth'(part);
        u.uop.crack_cnt = CrackWidth'(cracks);
        u.uop.last      = (part == cracks - 1);
        if ((cracks == 1) && (stack_form == 0) && ($urandom_range(0, 9) == 0)) begin
          u.uop.fuse    = FUSE_LUI_ADDI;
          u.uop.offset2 = offset_t'(parcel);
          u.uop.len32_2 = len32;
        end
        if (shape.vector && (index + part == 0)) u.uop.cls = CLS_VALU;
        if (shape.setters && (cracks == 1) && (stack_form == 0) && ($urandom_range(
                0, 5
            ) == 0)) begin
          u.uop.cls         = CLS_VSET;
          u.uop.op          = OP_VSETVLI;
          u.uop.fuse        = FUSE_NONE;
          state.unknown     = 1'b0;
          state.vtype       = '0;
          state.vtype.vsew  = 3'($urandom_range(0, 3));
          state.vtype.vlmul = 3'($urandom_range(0, 3));
        end
        if (shape.fault_uop && (index + part == e.count - 1)) u.uop.cls = CLS_FAULT;
        if (shape.setvl && (index + part == 0)) begin
          u.uop.cls     = CLS_VSET;
          u.uop.op      = OP_VSETVL;
          state.unknown = 1'b1;
          state.tag     = 3'd3;
        end else if (shape.setvl && (index + part == 1)) begin
          // The vector uop after the vsetvl is cracked under the returned vtype
          u.uop.cls        = CLS_VALU;
          state.unknown    = 1'b0;
          state.vtype      = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: 3'd2, vlmul: 3'd1};
          e.returned_vtype = 1'b1;
        end
        u.ftq              = ftq;
        u.vstate           = state;
        u.from_rom         = shape.rom && (index + part == 0);
        e.uops[index+part] = u;
        e.sp_mark[index+part] = (part == 0) && (cracks > 1) && (stack_form >= 3);
      end
      index = index + cracks - 1;
      e.info.end_parcel = parcel_t'(parcel + int'(len32));
      parcel = parcel + 1 + int'(len32);
    end

    // Shift a carry-out entry up to parcel 14
    if (shape.carry_out && !carried && (e.count > 0)) begin
      int shift;
      shift = last_usable - int'(e.info.end_parcel);
      for (int index = 0; index < e.count; index++) begin
        e.uops[index].uop.offset = offset_t'(int'(e.uops[index].uop.offset) + shift);
        if (e.uops[index].uop.fuse != FUSE_NONE) begin
          e.uops[index].uop.offset2 = offset_t'(int'(e.uops[index].uop.offset2) + shift);
        end
      end
      e.info.start = offset_t'(shift);
    end

    // The first half of the straddling instruction ends the entry
    if (shape.carry_out) e.info.end_parcel = parcel_t'(LastParcel);
    entry_table[slot] = e;
    program_vstate = state;
    program_carry = e.carry_out;
    ftq_table[ftq.idx] = e.info;
    ftq_owner[ftq.idx] = entries_made;
    entries_made++;

    // The FTQ allocates the slot one cycle ahead of any fetch of it
    alloc_valid[0] = 1'b1;
    alloc_ftq      = ftq;
    step();
  endtask

  function automatic vstate_t exit_vstate_of(entry_t e);
    return (e.count == 0) ? e.entry_vstate : e.uops[e.count-1].vstate;
  endfunction

  // Stack deltas of an entry, one uop at a time with the rules of
  // doc/sp_tracker.rst section 2 and no overflow: the delta before each uop
  // from the entry start, absolute after a reset point
  localparam reg_t StackReg = '{rclass: RC_INT, idx: RegIdxWidth'(2)};

  typedef struct {
    int   delta_before[MaxEntryUops];
    logic absolute[MaxEntryUops];
    logic reset[MaxEntryUops];
    int   net;
    logic net_absolute;
    logic wide;
  } stack_model_t;

  function automatic stack_model_t stack_model(entry_t e);
    stack_model_t m;
    int           running;
    logic         absolute;
    m        = '{default: '0};
    running  = 0;
    absolute = 1'b0;
    for (int index = 0; index < e.count; index++) begin
      uop_t u;
      logic single;
      logic touch;
      logic adjust;
      logic rebase;
      u = e.uops[index].uop;
      single = (u.crack_idx == 0) && u.last;
      touch  = (u.dst == StackReg) || (u.src[0] == StackReg) || (u.src[1] == StackReg) ||
               (u.src[2] == StackReg);
      adjust = single && (u.cls == CLS_ALU) && (u.op == OP_ADD) && (u.dst == StackReg) &&
               (u.src[0] == StackReg) && (u.src[1].rclass == RC_NONE);
      rebase = single && (u.src[0] == StackReg) && (u.dst != StackReg) &&
               (u.src[1] != StackReg) && (u.src[2] != StackReg) &&
               ((u.cls == CLS_LOAD) || (u.cls == CLS_STORE) ||
                ((u.cls == CLS_ALU) && (u.op == OP_ADD) && (u.src[1].rclass == RC_NONE)));
      m.delta_before[index] = running;
      m.absolute[index] = absolute;
      // The first uop of a cracked instruction resets when any of its uops
      // names sp
      if ((u.crack_idx == 0) && !u.last) begin
        for (int later = index + 1; later < e.count; later++) begin
          uop_t v;
          v = e.uops[later].uop;
          touch = touch || (v.dst == StackReg) || (v.src[0] == StackReg) ||
                  (v.src[1] == StackReg) || (v.src[2] == StackReg);
          if (v.last) break;
        end
      end
      m.reset[index] = touch && !adjust && !rebase;
      if ((running > 2047) || (running < -2048)) m.wide = 1'b1;
      if (m.reset[index]) begin
        running  = 0;
        absolute = 1'b1;
      end else if (adjust) begin
        running = running + int'($signed(u.imm[11:0]));
      end
      if ((running > 2047) || (running < -2048)) m.wide = 1'b1;
    end
    m.net          = running;
    m.net_absolute = absolute;
    return m;
  endfunction

  // Rules of doc/uop_cache.rst, sections 5.2 and 9, that the entry or the
  // line of its carried half breaks
  function automatic string refused_by(int entry);
    entry_t e;
    entry_t previous;
    logic   vec;
    e        = entry_table[slot_of(entry)];
    previous = entry_table[slot_of(entry+ProgramSlots-1)];
    if ((e.info.start < 0) && previous.fault) return "carried half without an I-cache way";
    if ((e.info.start < 0) && previous.next_line && (previous.next_ic != e.ic)) begin
      return "carried half read with another line";
    end
    if (e.hint) return "look-ahead hit";
    if (e.suppress) return "fusion-suppress refetch";
    if (!e.fetched || e.fault) return "no I-cache way";
    if (e.count > UcWindowUops) return "more than 24 uops";
    if (e.returned_vtype) return "returned vtype";
    if (stack_model(e).wide) return "relative stack delta outside 12 bits";
    vec = 1'b0;
    for (int index = 0; index < e.count; index++) begin
      if (e.uops[index].from_rom) return "ROM uop";
      if (e.uops[index].uop.cls == CLS_FAULT) return "fault uop";
      if (is_vector(e.uops[index].uop)) vec = 1'b1;
    end
    if (vec && (e.entry_vstate.unknown || exit_vstate_of(e).unknown)) begin
      return "vector window with an unknown vtype";
    end
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Inclusion events
  // --------------------------------------------------------------------------

  // A broadcast of an entry's (set, way) from its fetch response on, or a
  // fence.i, sfence.vma or I-cache flush, keeps it from being committed. A
  // carried entry is also kept out by a broadcast of the line of its
  // carried half from the fetch of the entry before it.
  task automatic mark_inclusion();
    for (int entry = entries_made - ProgramSlots / 2; entry < entries_made; entry++) begin
      int     slot;
      logic   carried;
      logic   clear;
      logic   own_hit;
      logic   next_hit;
      entry_t previous;
      if (entry < 0) continue;
      slot  = slot_of(entry);
      clear = ic_flush_all || fence_i || sfence_valid;
      if (resp_fire && (resp.ftq == entry_table[slot].ftq) && (ftq_owner[resp.ftq.idx] == entry) &&
          !entry_table[slot].resolved && !entry_table[slot].committed) begin
        entry_table[slot].fetched = 1'b1;
      end

      // The line and the next-line read that a carried entry after this one
      // takes its first half from
      own_hit = evict_valid && (evict == entry_table[slot].ic);
      next_hit = evict_valid && entry_table[slot].next_line && (evict == entry_table[slot].next_ic);
      if (entry_table[slot].fetched && (own_hit || next_hit || clear)) begin
        entry_table[slot].line_lost = 1'b1;
      end
      if (entry_table[slot].resolved || entry_table[slot].committed) continue;
      carried  = (entry_table[slot].info.start < 0) && (entry > 0);
      previous = entry_table[slot_of(entry+ProgramSlots-1)];
      if (carried && previous.line_lost) entry_table[slot].inval = 1'b1;
      if (!entry_table[slot].fetched) continue;
      if (own_hit || clear) entry_table[slot].inval = 1'b1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Collector
  // --------------------------------------------------------------------------

  // The chunks are collected as the uop cache does (doc/uop_cache.rst,
  // section 5), and a collected entry that would be committed is compared
  // with the program
  logic     collecting;
  logic     collect_bad;
  uc_fill_t collect_first;
  uc_fill_t collect_last;
  uop_t     collect_uops        [$];
  logic     collect_vec;
  int       collect_before      [$];
  logic     collect_absolute    [$];
  logic     collect_reset       [$];
  int       commit_before       [$];
  logic     commit_absolute     [$];
  logic     commit_reset        [$];
  int       wide_refusals;
  int       stack_resets;
  int       stack_absolutes;
  int       stack_nets;
  logic     commit_pending;
  uc_fill_t commit_first;
  uc_fill_t commit_last;
  uop_t     commit_uops         [$];
  int       commits;
  int       carried_commits;
  int       carry_out_commits;
  int       empty_commits;
  int       refused;
  int       room_skips;
  logic     empty_sent;
  int       empty_waiting;
  int       empty_waiting_cycle;

  function automatic logic refs_hit(uc_fill_t first);
    return (evict_valid &&
            ((evict == first.ic) || (first.carried && (evict == first.carried_ic)))) ||
        ic_flush_all || fence_i || sfence_valid;
  endfunction

  // A first chunk that names an I-cache way names the one of its entry's
  // own fetch response, never that of an earlier entry of its FTQ slot
  task automatic check_reference();
    for (
        int entry = entries_made - 1;
        entry >= 0 && entry >= entries_made - ProgramSlots / 2;
        entry--
    ) begin
      entry_t e;
      e = entry_table[slot_of(entry)];
      if (e.ftq != fill.ftq) continue;
      if (!e.fetched) begin
        fail($sformatf("entry %0d names an I-cache way without a fetch of its own", entry));
      end else if (fill.ic != e.ic) begin
        fail($sformatf("entry %0d names another I-cache way than its fetch", entry));
      end
      return;
    end
  endtask

  task automatic collect_cycle();
    // Commit of the entry completed in the previous cycle
    if (commit_pending && !refs_hit(commit_first)) commit_entry();
    commit_pending = 1'b0;

    if (collecting && refs_hit(collect_first)) collecting = 1'b0;
    empty_sent = fill_valid && fill.first && (fill.count == 0);
    if (empty_sent && (empty_waiting >= 0)) begin
      if (fill.ftq == entry_table[slot_of(empty_waiting)].ftq) empty_waiting = -1;
    end
    if (!fill_valid) return;
    if (fill.first && fill.ic_valid) check_reference();
    if (fill.first) begin
      collecting    = 1'b1;
      collect_bad   = 1'b0;
      collect_first = fill;
      collect_vec   = 1'b0;
      collect_uops.delete();
      collect_before.delete();
      collect_absolute.delete();
      collect_reset.delete();
      if (!fill.ic_valid) collect_bad = 1'b1;
    end else if (!collecting || (fill.ftq != collect_first.ftq)) begin
      collecting = 1'b0;
      return;
    end
    if (fill.fault || refs_hit(collect_first)) collect_bad = 1'b1;

    // A relative stack delta outside 12 bits keeps the entry out
    if (fill.sp_wide) begin
      if (!collect_bad) wide_refusals++;
      collect_bad = 1'b1;
    end
    for (int slot = 0; slot < int'(fill.count); slot++) begin
      if (fill.rom[slot] || fill.vec_returned[slot] || (fill.uops[slot].cls == CLS_FAULT)) begin
        collect_bad = 1'b1;
      end
      if (is_vector(fill.uops[slot])) collect_vec = 1'b1;
      collect_uops.push_back(fill.uops[slot]);
      collect_before.push_back(int'(fill.sp_rel[slot]));
      collect_absolute.push_back(fill.sp_abs[slot]);
      collect_reset.push_back(fill.sp_reset[slot]);
    end
    if (collect_uops.size() > UcWindowUops) collect_bad = 1'b1;
    if (fill.last) begin
      collecting = 1'b0;
      if (collect_vec && (collect_first.entry_vstate.unknown || fill.exit_vstate.unknown)) begin
        collect_bad = 1'b1;
      end
      if (!collect_bad) begin
        commit_pending = 1'b1;
        commit_first   = collect_first;
        commit_last    = fill;
        commit_uops    = collect_uops;
        commit_before   = collect_before;
        commit_absolute = collect_absolute;
        commit_reset    = collect_reset;
      end
    end
  endtask

  // Find the program entry of a commit and check its content
  task automatic commit_entry();
    int      found;
    entry_t  e;
    entry_t  previous;
    vstate_t exit_state;
    string   rule;
    commits++;
    found = -1;
    for (
        int entry = entries_made - 1;
        entry >= 0 && entry >= entries_made - ProgramSlots / 2;
        entry--
    ) begin
      if ((entry_table[slot_of(
              entry
          )].ftq == commit_first.ftq) && !entry_table[slot_of(
              entry
          )].resolved) begin
        found = entry;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("commit of FTQ pointer %0d matches no entry", commit_first.ftq));
      return;
    end
    e          = entry_table[slot_of(found)];
    previous   = entry_table[slot_of(found+ProgramSlots-1)];
    exit_state = exit_vstate_of(e);
    if (e.committed) fail($sformatf("entry %0d committed twice", found));
    entry_table[slot_of(found)].committed = 1'b1;
    rule = refused_by(found);
    if (rule != "") fail($sformatf("entry %0d committed although refused (%s)", found, rule));
    if (e.inval) fail($sformatf("entry %0d committed after an inclusion event", found));
    if (e.broken || !e.complete) fail($sformatf("entry %0d committed without all its uops", found));
    if (e.unformed) fail($sformatf("entry %0d committed although it started third", found));
    if (commit_uops.size() != e.count) begin
      fail($sformatf("entry %0d committed %0d uops of %0d", found, commit_uops.size(), e.count));
    end else begin
      for (int index = 0; index < e.count; index++) begin
        if (commit_uops[index] != e.uops[index].uop) begin
          fail($sformatf("entry %0d uop %0d differs", found, index));
          break;
        end
      end
    end
    if ((commit_first.window != e.info.window) || (commit_first.start != e.info.start) ||
        (commit_last.end_parcel != e.info.end_parcel)) begin
      fail($sformatf("entry %0d window, start or end differs", found));
    end
    if ((commit_first.entry_vstate != e.entry_vstate) ||
        (commit_last.exit_vstate != exit_state)) begin
      fail($sformatf("entry %0d vtype state differs", found));
    end
    if ((commit_first.ic != e.ic) || (commit_first.ctx != e.ctx)) begin
      fail($sformatf("entry %0d I-cache way or context differs", found));
    end
    // The pages of this testbench are never global
    if (commit_first.global_page) fail($sformatf("entry %0d committed as a global page", found));

    // Carry flags and the line of the carried half
    if (e.info.start < 0) carried_commits++;
    if (e.carry_out) carry_out_commits++;
    if (e.count == 0) empty_commits++;
    if (commit_first.carried != (e.info.start < 0)) begin
      fail($sformatf("entry %0d carried flag differs", found));
    end
    if (commit_last.carry_out != e.carry_out) begin
      fail($sformatf("entry %0d carry-out flag differs", found));
    end
    if (commit_first.carried && (commit_first.carried_ic != previous.ic)) begin
      fail($sformatf("entry %0d carried (set, way) differs", found));
    end

    // Stack deltas of every uop and after the entry
    begin
      stack_model_t m;
      m = stack_model(e);
      if (commit_before.size() == e.count) begin
        for (int index = 0; index < e.count; index++) begin
          if ((commit_before[index] != m.delta_before[index]) ||
              (commit_absolute[index] != m.absolute[index]) ||
              (commit_reset[index] != m.reset[index])) begin
            fail($sformatf(
                 "entry %0d uop %0d stack delta %0d abs %0d reset %0d, expected %0d %0d %0d",
                 found,
                 index,
                 commit_before[index],
                 commit_absolute[index],
                 commit_reset[index],
                 m.delta_before[index],
                 m.absolute[index],
                 m.reset[index]
                 ));
            break;
          end
          if (m.reset[index]) stack_resets++;
          if (m.absolute[index]) stack_absolutes++;
        end
      end
      if ((int'(commit_last.sp_net) != m.net) || (commit_last.sp_net_abs != m.net_absolute)) begin
        fail($sformatf(
             "entry %0d net stack delta %0d abs %0d, expected %0d %0d",
             found,
             commit_last.sp_net,
             commit_last.sp_net_abs,
             m.net,
             m.net_absolute
             ));
      end
      if (m.net != 0) stack_nets++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Chunk queue bound
  // --------------------------------------------------------------------------

  // An upper bound of the chunk queue: every group forms a chunk for its
  // slot-0 entry and for the entry that starts after it, one chunk leaves a
  // cycle, and an entry whose chunk may have found the queue full may stay
  // unfilled
  int   queue_bound;
  logic formed_valid;
  int   formed_entries[$];

  // The chunk of an entry without uops is formed with the first chunk of
  // the carried entry after it and waits in its own register. A second one
  // formed while the first may still wait can be dropped, and a cycle that
  // sends one pops no queued chunk.
  task automatic form_chunks();
    if ((queue_bound > 0) && !empty_sent) queue_bound--;
    if (!formed_valid) return;
    foreach (formed_entries[index]) begin
      int slot;
      slot = slot_of(formed_entries[index]);
      if (index >= 2) begin
        entry_table[slot].unformed = 1'b1;
      end else if (queue_bound < QueueDepth) begin
        queue_bound++;
      end else begin
        entry_table[slot].room_unsure = 1'b1;
      end
      entry_table[slot].last_formed = cycle;
      if (!entry_table[slot].formed) form_empty(formed_entries[index]);
      entry_table[slot].formed = 1'b1;
    end
  endtask

  task automatic form_empty(int entry);
    int slot;
    int empty;
    slot  = slot_of(entry);
    empty = slot_of(entry + ProgramSlots - 1);
    if ((entry == 0) || (entry_table[slot].info.start >= 0)) return;
    if (entry_table[empty].count != 0) return;
    entry_table[empty].complete    = 1'b1;
    entry_table[empty].last_formed = cycle;
    entry_table[empty].unformed    = entry_table[slot].unformed;
    entry_table[empty].room_unsure = entry_table[slot].room_unsure;
    if ((empty_waiting >= 0) && (cycle - empty_waiting_cycle <= QueueDepth + 3)) begin
      entry_table[empty].room_unsure = 1'b1;
    end
    empty_waiting       = entry - 1;
    empty_waiting_cycle = cycle;
  endtask

  // --------------------------------------------------------------------------
  // Resolution
  // --------------------------------------------------------------------------

  int must_fill;
  int filled;

  // An entry is settled a few cycles after its last chunk was formed: it
  // must have been committed exactly when no rule refused it
  task automatic resolve(logic all);
    for (int entry = entries_made - ProgramSlots / 2; entry < entries_made; entry++) begin
      int     slot;
      entry_t e;
      logic   expected;
      string  rule;
      if (entry < 0) continue;
      slot = slot_of(entry);
      e    = entry_table[slot];
      if (e.resolved) continue;
      if (!e.complete && !e.broken && !all) continue;
      if (!all && (cycle < e.last_formed + ResolveDelay)) continue;
      entry_table[slot].resolved = 1'b1;
      rule = refused_by(entry);
      expected = (rule == "") && !e.inval && !e.broken && e.complete && !e.unformed;
      if (expected && !e.room_unsure) begin
        must_fill++;
        if (!e.committed) fail($sformatf("entry %0d of %0d uops not committed", entry, e.count));
      end
      if (e.committed) filled++;
      else if (rule != "") refused++;
      else if (e.room_unsure) room_skips++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  int   last_progress;
  logic take_fired;

  task automatic idle_inputs();
    flush_all       = 1'b0;
    alloc_valid     = '0;
    alloc_ftq       = '0;
    resp_fire       = 1'b0;
    resp            = '0;
    carry_out_valid = 1'b0;
    carry_out_ftq   = '0;
    suppress_valid  = 1'b0;
    suppress_ftq    = '0;
    evict_valid     = 1'b0;
    evict           = '0;
    ic_flush_all    = 1'b0;
    fence_i         = 1'b0;
    sfence_valid    = 1'b0;
    take            = 1'b0;
    group_valid     = '0;
    group_uops      = '{default: '0};
    group_sp        = '0;
    group_vstate    = '0;
  endtask

  // Hint and suppress inputs follow the entries that hold the FTQ slots
  always_comb begin
    hint_hit = '0;
    for (int slot = 0; slot < FtqDepth; slot++) begin
      hint_hit[slot] = entry_table[slot_of(ftq_owner[slot])].hint;
    end
  end

  logic    [DeliverWidth-1:0] sent_valid;
  uq_uop_t                    sent_uops   [DeliverWidth];
  logic    [DeliverWidth-1:0] held_valid;
  uq_uop_t                    held_uops   [DeliverWidth];
  logic    [DeliverWidth-1:0] sent_sp;
  logic    [DeliverWidth-1:0] held_sp;
  int                         sent_entries[           $];

  // The path choice names the fusion-suppress refetch while it is in flight
  function automatic int pending_suppress();
    for (
        int entry = entries_made - 1;
        entry >= 0 && entry >= entries_made - ProgramSlots / 2;
        entry--
    ) begin
      if (entry_table[slot_of(entry)].suppress && !entry_table[slot_of(entry)].resolved)
        return entry;
    end
    return -1;
  endfunction

  task automatic step();
    int suppressed;
    suppressed = pending_suppress();
    if (suppressed >= 0) begin
      suppress_valid = 1'b1;
      suppress_ftq   = entry_table[slot_of(suppressed)].ftq;
    end
    #1;
    take_fired = take;
    @(posedge clk_i);
    mark_inclusion();
    collect_cycle();
    form_chunks();
    formed_valid = 1'b0;
    formed_entries.delete();
    if (take_fired) begin
      formed_valid   = 1'b1;
      formed_entries = sent_entries;
    end
    if (flush_all) begin
      // Entries cut by the flush are never whole
      for (int entry = entries_made - ProgramSlots / 2; entry < entries_made; entry++) begin
        if ((entry >= 0) && (entry_table[slot_of(
                entry
            )].taken > 0) && !entry_table[slot_of(
                entry
            )].complete) begin
          entry_table[slot_of(entry)].broken = 1'b1;
        end
      end
    end
    resolve(1'b0);
    cycle++;
    if (fill_valid || take_fired) last_progress = cycle;
    if (cycle - last_progress > Watchdog) begin
      $fatal(1, "watchdog: no group or chunk for %0d cycles in case %s", Watchdog, case_name);
    end
    @(negedge clk_i);
    idle_inputs();

    // The legacy group stays on the port while the merge does not take it
    if (take_fired) begin
      held_valid = sent_valid;
      held_uops  = sent_uops;
      held_sp    = sent_sp;
    end
    group_valid = held_valid;
    group_uops  = held_uops;
    group_sp    = held_sp;
  endtask

  // Fetch responses and carry reports of an entry, ahead of its uops
  task automatic fetch_entry(int entry);
    entry_t e;
    e               = entry_table[slot_of(entry)];
    resp_fire       = 1'b1;
    resp            = '0;
    resp.ftq        = e.ftq;
    resp.window     = e.info.window;
    resp.start      = (e.count == 0) ? parcel_t'(LastParcel) : '0;
    resp.ic         = e.ic;
    resp.fault      = e.fault ? FF_PAGE_FAULT : FF_NONE;
    resp.next_valid = e.next_line;
    resp.next_ic    = e.next_ic;
    if (e.carry_out) begin
      carry_out_valid = 1'b1;
      carry_out_ftq   = e.ftq;
    end
  endtask

  // Uops of entries from the merge, in groups of up to eight uops with at
  // most max_starts entry starts, while random events arrive
  int sent_entry;
  int sent_uop;
  int gap_percent = 40;
  int event_percent = 3;
  int slot_cap = DeliverWidth;

  task automatic send_group(int slot_limit, int max_starts, int limit);
    int starts;
    int slot;
    group_valid = '0;
    group_uops  = '{default: '0};
    group_sp    = '0;
    sent_entries.delete();
    starts = 0;
    slot   = 0;
    while ((sent_entry < limit) && (entry_table[slot_of(sent_entry)].count == 0)) begin
      entry_table[slot_of(sent_entry)].ctx = context_tag(context_now);
      sent_entry++;
    end
    group_vstate = (sent_uop == 0) ? entry_table[slot_of(sent_entry)].entry_vstate :
        entry_table[slot_of(sent_entry)].uops[sent_uop-1].vstate;
    while ((slot < slot_limit) && (sent_entry < limit)) begin
      int e;
      e = slot_of(sent_entry);

      // An entry without uops gives no slot
      if (entry_table[e].count == 0) begin
        entry_table[e].ctx = context_tag(context_now);
        sent_entry++;
        continue;
      end
      if (sent_uop == 0) begin
        if (starts == max_starts) break;
        starts++;
      end
      if ((sent_entries.size() == 0) || (sent_entries[$] != sent_entry)) begin
        sent_entries.push_back(sent_entry);
      end
      group_valid[slot] = 1'b1;
      group_uops[slot]  = entry_table[e].uops[sent_uop];
      group_sp[slot]    = entry_table[e].sp_mark[sent_uop];
      entry_table[e].ctx = context_tag(context_now);
      entry_table[e].taken++;
      entry_table[e].last_formed = cycle + 1;
      slot++;
      sent_uop++;
      if (sent_uop == entry_table[e].count) begin
        entry_table[e].complete = 1'b1;
        sent_entry++;
        sent_uop = 0;
      end
    end
    take       = (group_valid != '0);
    sent_valid = group_valid;
    sent_uops  = group_uops;
    sent_sp    = group_sp;
  endtask

  // Random inclusion events of the cycle
  task automatic random_events();
    // Directed cases run without events
    if (event_percent == 0) return;
    if ($urandom_range(0, 99) < event_percent) begin
      evict_valid = 1'b1;
      evict       = ic_pool[$urandom_range(0, 3)];
      if ($urandom_range(0, 3) == 0) evict.way = ~evict.way;
    end
    case ($urandom_range(
        0, 999
    ))
      0:       fence_i = 1'b1;
      1:       sfence_valid = 1'b1;
      2:       ic_flush_all = 1'b1;
      default: ;
    endcase
  endtask

  // Fetch and deliver every entry made so far
  task automatic deliver_all(int max_starts);
    int fetched;
    fetched = sent_entry;
    while ((fetched < entries_made) && entry_table[slot_of(fetched)].fetched) fetched++;
    while (sent_entry < entries_made) begin
      int limit;
      limit = fetched;
      if ((fetched < entries_made) && ((fetched <= sent_entry) || ($urandom_range(
              0, 1
          ) == 1))) begin
        fetch_entry(fetched);
        fetched++;
      end
      if ((limit > sent_entry) && ($urandom_range(0, 99) >= gap_percent)) begin
        send_group($urandom_range(1, slot_cap), max_starts, limit);
      end
      random_events();
      step();
    end
  endtask

  task automatic drain();
    repeat (ResolveDelay + 4) begin
      last_progress = cycle;
      step();
    end
    resolve(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  // Entries of the given shapes, delivered one group each with no events,
  // then each checked for the expected outcome
  task automatic directed(string name, shape_t shape, logic expect_fill);
    int entry;
    case_name = name;
    entry     = entries_made;
    make_entry(shape);
    gap_percent   = 0;
    event_percent = 0;
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry)].committed != expect_fill) begin
      fail($sformatf(
           "entry %s, expected %s",
           entry_table[slot_of(
               entry
           )].committed ? "filled" : "not filled",
           expect_fill ? "filled" : "not filled"
           ));
    end
    gap_percent   = 40;
    event_percent = 3;
  endtask

  task automatic directed_cases();
    shape_t shape;

    directed("one chunk", plain_shape(5), 1'b1);
    directed("two chunks", plain_shape(13), 1'b1);
    directed("three ways", plain_shape(24), 1'b1);
    directed("more than three ways", plain_shape(25), 1'b0);

    shape = plain_shape(6);
    shape.rom = 1'b1;
    directed("ROM uop", shape, 1'b0);
    shape = plain_shape(6);
    shape.fault_uop = 1'b1;
    directed("fault uop", shape, 1'b0);
    shape = plain_shape(6);
    shape.fault = 1'b1;
    directed("fetch fault", shape, 1'b0);
    shape = plain_shape(6);
    shape.hint = 1'b1;
    directed("look-ahead hit", shape, 1'b0);
    shape = plain_shape(6);
    shape.suppress = 1'b1;
    directed("fusion-suppress refetch", shape, 1'b0);
    shape = plain_shape(4);
    shape.setvl = 1'b1;
    directed("returned vtype", shape, 1'b0);

    // An adjustment, then a cracked instruction that reads sp in its second
    // uop only, every uop in a group of its own as the sequencer sends the
    // first uop of an instruction at the head of an idle engine. The first
    // uop of the crack is the reset point.
    shape = plain_shape(3);
    shape.late_stack = 1'b1;
    slot_cap = 1;
    directed("stack read after the first uop", shape, 1'b1);
    slot_cap = DeliverWidth;

    carried_cases();

    // Vector windows need both vtypes
    shape = plain_shape(3);
    shape.vector = 1'b1;
    directed("vector window", shape, 1'b1);
    program_vstate = '{unknown: 1'b1, tag: 3'd1, vtype: '0};
    directed("vector window, unknown vtype", shape, 1'b0);
    program_vstate = '0;

    inclusion_cases();
    group_cases();
    flush_case();
    context_flush_case();
    empty_pair_case();
  endtask

  // A carry-out entry or an entry without uops, then the carried entry
  // after it, with an optional broadcast of the first entry's line between
  // the two fetches
  task automatic carried_pair(string name, shape_t shape, logic broadcast, logic expect_first,
                              logic expect_second);
    int entry;
    case_name     = name;
    entry         = entries_made;
    gap_percent   = 0;
    event_percent = 0;
    make_entry(shape);
    make_entry(plain_shape(5));
    if (broadcast) begin
      foreach (ic_pool[index]) begin
        if (ic_pool[index] != entry_table[slot_of(entry)].ic) begin
          entry_table[slot_of(entry+1)].ic = ic_pool[index];
        end
      end
    end
    fetch_entry(entry);
    step();
    if (broadcast) begin
      evict_valid = 1'b1;
      evict       = entry_table[slot_of(entry)].ic;
    end
    fetch_entry(entry + 1);
    step();
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry)].committed != expect_first) begin
      fail($sformatf("first entry %sfilled", expect_first ? "not " : ""));
    end
    if (entry_table[slot_of(entry+1)].committed != expect_second) begin
      fail($sformatf("carried entry %sfilled", expect_second ? "not " : ""));
    end
    gap_percent   = 40;
    event_percent = 3;
  endtask

  task automatic carried_cases();
    shape_t   shape;
    int       entry;
    ftq_ptr_t stale;
    ic_ref_t  stale_next_ic;

    shape = plain_shape(6);
    shape.carry_out = 1'b1;
    carried_pair("carry-out", shape, 1'b0, 1'b1, 1'b1);
    carried_pair("carried half broadcast", shape, 1'b1, 1'b0, 1'b0);
    shape = plain_shape(0);
    shape.empty = 1'b1;
    carried_pair("entry without uops", shape, 1'b0, 1'b1, 1'b1);
    shape.next_line = 1'b1;
    carried_pair("next-line first instruction", shape, 1'b0, 1'b1, 1'b1);
    shape.next_moved = 1'b1;
    carried_pair("next line from another line", shape, 1'b0, 1'b1, 1'b0);

    // A later redirect reads the next line before the carried entry's uops
    // arrive
    case_name        = "next-line read replaced";
    gap_percent      = 0;
    event_percent    = 0;
    entry            = entries_made;
    shape            = plain_shape(0);
    shape.empty      = 1'b1;
    shape.next_line  = 1'b1;
    shape.next_moved = 1'b1;
    make_entry(shape);
    make_entry(plain_shape(5));
    shape.next_moved = 1'b0;
    make_entry(shape);
    make_entry(plain_shape(3));
    for (int index = 0; index < 4; index++) begin
      fetch_entry(entry + index);
      step();
    end
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry+1)].committed) fail("carried entry filled");
    gap_percent   = 40;
    event_percent = 3;

    // The FTQ pointer of a next-line read comes round again, and its entry
    // is fetched without the next line
    stale         = entry_table[slot_of(entries_made-2)].ftq;
    stale_next_ic = entry_table[slot_of(entries_made-2)].next_ic;
    case_name     = "stale next-line read";
    while (ftq_ptr_t'(ftq_base + entries_made) != stale) begin
      make_entry(plain_shape(1));
      if ((entries_made % 8 == 0) || (ftq_ptr_t'(ftq_base + entries_made) == stale)) deliver_all(1);
    end
    drain();
    gap_percent = 0;
    event_percent = 0;
    shape = plain_shape(6);
    shape.carry_out = 1'b1;
    entry = entries_made;
    make_entry(shape);
    make_entry(plain_shape(5));
    foreach (ic_pool[index]) begin
      if (ic_pool[index] != stale_next_ic) entry_table[slot_of(entry+1)].ic = ic_pool[index];
    end
    fetch_entry(entry);
    step();
    fetch_entry(entry + 1);
    step();
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry)].ftq != stale) fail("entry not at the pointer of the read");
    if (!entry_table[slot_of(entry+1)].committed) fail("carried entry not filled");

    // After a restart the FTQ slots of two filled entries are allocated
    // again, to an entry without uops and the carried entry after it. The
    // carried entry's one instruction comes whole from the next-line read
    // of the entry before, which names the line of the slot's last
    // occupant, and its uops arrive before its own fetch response.
    case_name = "carried entry before its own fetch";
    entry     = entries_made;
    make_entry(plain_shape(3));
    make_entry(plain_shape(4));
    fetch_entry(entry);
    step();
    fetch_entry(entry + 1);
    step();
    deliver_all(1);
    drain();
    flush_all = 1'b1;
    step();
    ftq_base        = ftq_base - 2;
    shape           = plain_shape(0);
    shape.empty     = 1'b1;
    shape.next_line = 1'b1;
    make_entry(shape);
    make_entry(plain_shape(1));
    entry_table[slot_of(entry+2)].next_ic = entry_table[slot_of(entry+1)].ic;
    entry_table[slot_of(entry+3)].ic      = entry_table[slot_of(entry+1)].ic;
    fetch_entry(entry + 2);
    step();
    send_group(8, 1, entries_made);
    step();
    drain();
    if (entry_table[slot_of(entry+3)].ftq != entry_table[slot_of(entry+1)].ftq) begin
      fail("carried entry not in the slot of the earlier entry");
    end
    if (!entry_table[slot_of(entry+2)].committed) fail("entry without uops not filled");
    if (entry_table[slot_of(entry+3)].committed) fail("carried entry filled without its fetch");
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // Broadcasts before the uops arrive and while the chunk waits
  task automatic inclusion_cases();
    int entry;
    case_name     = "broadcast before uops";
    entry         = entries_made;
    gap_percent   = 0;
    event_percent = 0;
    make_entry(plain_shape(5));
    fetch_entry(entry);
    step();
    evict_valid = 1'b1;
    evict       = entry_table[slot_of(entry)].ic;
    step();
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry)].committed) fail("broadcast entry filled");

    case_name = "broadcast of another way";
    entry     = entries_made;
    make_entry(plain_shape(5));
    fetch_entry(entry);
    step();
    evict_valid = 1'b1;
    evict       = entry_table[slot_of(entry)].ic;
    evict.set   = ~evict.set;
    step();
    deliver_all(1);
    drain();
    if (!entry_table[slot_of(entry)].committed) fail("entry not filled");

    // Broadcasts around the commit of an entry of two chunks: the model
    // decides each from the cycle of the commit, and both outcomes must occur
    begin
      int outcomes;
      outcomes = 0;
      for (int when = 0; when < 4; when++) begin
        case_name = $sformatf("broadcast %0d cycles after the uops", when);
        entry     = entries_made;
        make_entry(plain_shape(16));
        make_entry(plain_shape(3));
        fetch_entry(entry);
        step();
        fetch_entry(entry + 1);
        step();
        send_group(8, 1, entries_made);
        step();
        send_group(8, 1, entries_made);
        step();
        send_group(8, 1, entries_made);
        repeat (when) step();
        evict_valid = 1'b1;
        evict       = entry_table[slot_of(entry)].ic;
        step();
        drain();
        outcomes |= entry_table[slot_of(entry)].committed ? 2 : 1;
      end
      if (outcomes != 3) fail("broadcasts around the commit gave one outcome only");
    end

    // Three groups of two entries in a row fill the queue, and a broadcast
    // meets the fourth entry's chunk while it waits
    case_name = "broadcast while waiting";
    entry     = entries_made;
    for (int index = 0; index < 6; index++) begin
      make_entry(plain_shape(4));
      entry_table[slot_of(entry+index)].ic = (index == 3) ? ic_pool[2] : ic_pool[index%2];
      fetch_entry(entry + index);
      step();
    end
    send_group(8, 2, entries_made);
    step();
    send_group(8, 2, entries_made);
    step();
    send_group(8, 2, entries_made);
    step();
    evict_valid = 1'b1;
    evict       = ic_pool[2];
    step();
    drain();
    if (entry_table[slot_of(entry+3)].room_unsure) fail("waiting chunk not formed");
    if (entry_table[slot_of(entry+3)].committed) fail("chunk filled after its way was broadcast");
    if (!entry_table[slot_of(entry+2)].committed) fail("chunk of another way not filled");

    case_name = "fence.i while waiting";
    entry     = entries_made;
    make_entry(plain_shape(12));
    fetch_entry(entry);
    step();
    send_group(8, 1, entries_made);
    step();
    send_group(8, 1, entries_made);
    fence_i = 1'b1;
    step();
    drain();
    if (entry_table[slot_of(entry)].committed) fail("entry filled across a fence.i");
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // Two and three entries in one group
  task automatic group_cases();
    int entry;
    gap_percent   = 0;
    event_percent = 0;
    case_name     = "second entry";
    entry         = entries_made;
    make_entry(plain_shape(3));
    make_entry(plain_shape(4));
    fetch_entry(entry);
    step();
    fetch_entry(entry + 1);
    step();
    send_group(8, 2, entries_made);
    step();
    drain();
    if (!entry_table[slot_of(entry)].committed || !entry_table[slot_of(entry+1)].committed) begin
      fail("both entries of a group not filled");
    end

    case_name = "second entry continues";
    entry     = entries_made;
    make_entry(plain_shape(3));
    make_entry(plain_shape(10));
    fetch_entry(entry);
    step();
    fetch_entry(entry + 1);
    step();
    deliver_all(2);
    drain();
    if (!entry_table[slot_of(entry+1)].committed) fail("second entry across groups not filled");

    case_name = "third entry";
    entry     = entries_made;
    make_entry(plain_shape(2));
    make_entry(plain_shape(2));
    make_entry(plain_shape(2));
    for (int index = 0; index < 3; index++) begin
      fetch_entry(entry + index);
      step();
    end
    send_group(8, 3, entries_made);
    step();
    drain();
    if (!entry_table[slot_of(
            entry
        )].committed || !entry_table[slot_of(
            entry+1
        )].committed || entry_table[slot_of(
            entry+2
        )].committed) begin
      fail("third entry of a group filled, or one of the first two not");
    end
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // A flush in the middle of an entry; the entry is refetched from its
  // start under the same FTQ pointer
  task automatic flush_case();
    int entry;
    case_name     = "flush";
    gap_percent   = 0;
    event_percent = 0;
    entry         = entries_made;
    make_entry(plain_shape(12));
    fetch_entry(entry);
    step();
    send_group(8, 1, entries_made);
    step();
    step();
    flush_all = 1'b1;
    step();
    sent_entry = entries_made;
    sent_uop   = 0;
    ftq_base   = ftq_base - 1;
    make_entry(plain_shape(7));
    deliver_all(1);
    drain();
    if (entry_table[slot_of(entry)].committed) fail("cut entry filled");
    if (!entry_table[slot_of(entry+1)].committed) fail("refetched entry not filled");
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // An entry taken at M in the cycle before a flush that returns to U. Its
  // chunk forms in the flush cycle and must keep the context it was
  // decoded under.
  task automatic context_flush_case();
    int       entry;
    context_t user;
    case_name     = "privilege change";
    gap_percent   = 0;
    event_percent = 0;
    user          = context_now;

    // Enter M
    flush_all        = 1'b1;
    context_now.priv = PRIV_M;
    step();

    // Take at M, flush to U
    entry = entries_made;
    make_entry(plain_shape(5));
    fetch_entry(entry);
    step();
    send_group(8, 1, entries_made);
    step();
    flush_all   = 1'b1;
    context_now = user;
    step();
    drain();
    if (!entry_table[slot_of(entry)].committed) fail("entry taken before the flush not filled");
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // Two entries without uops in groups of consecutive cycles, while the
  // queue head is a later chunk of a long entry before them. The first
  // waits in its register until a first chunk heads the queue, so the
  // second comes while it waits. Both carried entries and the first entry
  // without uops must be filled, each whole.
  task automatic empty_pair_case();
    int     entry;
    shape_t shape;
    case_name     = "two entries without uops";
    gap_percent   = 0;
    event_percent = 0;
    entry         = entries_made;
    shape         = plain_shape(0);
    shape.empty   = 1'b1;

    // Long entry, then two pairs of an entry without uops and its carried entry
    make_entry(plain_shape(20));
    make_entry(shape);
    make_entry(plain_shape(5));
    make_entry(shape);
    make_entry(plain_shape(5));
    for (int index = 0; index < 5; index++) begin
      fetch_entry(entry + index);
      step();
    end

    // Groups of eight uops in consecutive cycles
    repeat (4) begin
      send_group(8, 1, entries_made);
      step();
    end
    drain();
    if (!entry_table[slot_of(entry)].committed) fail("long entry not filled");
    if (!entry_table[slot_of(entry+1)].committed) fail("first entry without uops not filled");
    if (!entry_table[slot_of(entry+2)].committed) fail("first carried entry not filled");
    if (!entry_table[slot_of(entry+4)].committed) fail("second carried entry not filled");
    gap_percent   = 40;
    event_percent = 3;
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  task automatic random_traffic();
    case_name = "random";
    while (entries_made < RandomEntries) begin
      int burst;
      burst = $urandom_range(1, 12);
      repeat (burst) begin
        make_entry(random_shape());
      end
      // The vtype state changes only between windows
      if (!program_carry && ($urandom_range(0, 9) == 0)) begin
        program_vstate.unknown = !program_vstate.unknown;
      end
      gap_percent = ($urandom_range(0, 1) == 1) ? 0 : 50;
      deliver_all(1);
      if ($urandom_range(0, 7) == 0) begin
        flush_all = 1'b1;
        step();
      end
    end
    drain();
    $display(
        "random: %0d entries, %0d commits, %0d must-fill, %0d refused, %0d left to a full queue",
        entries_made, commits, must_fill, refused, room_skips);
    $display("random: %0d carried, %0d carry-out and %0d empty entries committed", carried_commits,
             carry_out_commits, empty_commits);
    if ((must_fill < RandomEntries / 4) || (refused < RandomEntries / 10)) begin
      fail("too few filled or refused entries");
    end
    if ((carried_commits < RandomEntries / 100) || (empty_commits < RandomEntries / 400)) begin
      fail("too few carried entries or entries without uops committed");
    end
    $display(
        "random: %0d stack reset points, %0d absolute deltas, %0d nonzero nets, %0d wide entries refused",
        stack_resets, stack_absolutes, stack_nets, wide_refusals);
    if ((stack_resets == 0) || (stack_absolutes == 0) || (stack_nets == 0) || (wide_refusals == 0)) begin
      fail("stack delta cases missing");
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    wide_refusals         = 0;
    stack_resets          = 0;
    stack_absolutes       = 0;
    stack_nets            = 0;
    context_now           = '0;
    context_now.priv      = PRIV_U;
    context_now.satp.mode = SATP_SV39;
    context_now.satp.asid = 16'h0042;
    foreach (ic_pool[index]) ic_pool[index] = ic_ref_t'($urandom);
    foreach (ftq_owner[index]) ftq_owner[index] = 0;
    foreach (ftq_table[index]) ftq_table[index] = '0;
    foreach (entry_table[index]) entry_table[index].hint = 1'b0;
    entries_made   = 0;
    ftq_base       = 0;
    program_vstate = '0;
    sent_entry     = 0;
    sent_uop       = 0;
    collecting     = 1'b0;
    commit_pending = 1'b0;
    queue_bound    = 0;
    program_carry  = 1'b0;
    empty_sent     = 1'b0;
    empty_waiting  = -1;
    formed_valid   = 1'b0;
    held_valid     = '0;
    held_uops      = '{default: '0};
    held_sp        = '0;
    last_progress  = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    load_known_failures();
    directed_cases();
    random_traffic();
    report_known_failures();

    $display("commits %0d, entries filled %0d", commits, filled);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

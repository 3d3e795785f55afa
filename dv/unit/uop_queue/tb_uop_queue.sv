// ============================================================================
// tb_uop_queue.sv
// Uop queue testbench with order and PC model
// ============================================================================

module tb_uop_queue;

  import flu_pkg::*;
  import flu_uop_queue_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Phases = 8;
  localparam int PhaseCycles = 2500;
  localparam int Watchdog = Phases * PhaseCycles * 2 + 600000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic        [DeliverWidth-1:0] uq_valid;
  uq_uop_t                        uq             [DeliverWidth];
  logic                           uq_ready;
  logic                           flush_all;
  context_t                       context_value;
  cfg_t                           cfg;
  logic        [ RenameWidth-1:0] rename_valid;
  rename_uop_t                    rename_uop     [ RenameWidth];
  logic                           rename_ready;
  ftq_ptr_t                       info_ptr       [ RenameWidth];
  ftq_info_t                      info           [ RenameWidth];
  logic        [             3:0] uops_decoder;
  logic        [             3:0] uops_rom;
  logic        [             3:0] uops_uop_cache;
  logic        [             3:0] uops_loop;
  logic        [             2:0] empty_slots;
  logic                           decode_redirect;
  logic                           program_mode;
  logic                           path_idle;
  logic                           lb_lock_valid;
  ftq_ptr_t                       lb_lock_ftq;
  vstate_t                        lb_lock_vstate;
  sp_delta_t                      lb_lock_sp_delta;
  logic        [  LoopStream-1:0] lb_entry_valid;
  lb_entry_t                      lb_entry       [  LoopStream];
  logic        [             1:0] lb_entry_take;
  logic                           lb_exit_valid;
  lb_exit_t                       lb_exit;
  logic                           lb_active;

  flu_uop_queue u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .uq_valid_i          (uq_valid),
      .uq_i                (uq),
      .uq_ready_o          (uq_ready),
      .flush_all_i         (flush_all),
      .decode_redirect_i   (decode_redirect),
      .path_idle_i         (path_idle),
      .context_i           (context_value),
      .cfg_i               (cfg),
      .rename_valid_o      (rename_valid),
      .rename_uop_o        (rename_uop),
      .rename_ready_i      (rename_ready),
      .out_info_ptr_o      (info_ptr),
      .out_info_i          (info),
      .lb_lock_valid_o     (lb_lock_valid),
      .lb_lock_ftq_o       (lb_lock_ftq),
      .lb_lock_vstate_o    (lb_lock_vstate),
      .lb_lock_sp_delta_o  (lb_lock_sp_delta),
      .lb_entry_valid_i    (lb_entry_valid),
      .lb_entry_i          (lb_entry),
      .lb_entry_take_o     (lb_entry_take),
      .lb_exit_valid_o     (lb_exit_valid),
      .lb_exit_o           (lb_exit),
      .lb_active_o         (lb_active),
      .uops_decoder_o      (uops_decoder),
      .uops_rom_o          (uops_rom),
      .uops_uop_cache_o    (uops_uop_cache),
      .uops_loop_o         (uops_loop),
      .rename_empty_slots_o(empty_slots)
  );

  // --------------------------------------------------------------------------
  // FTQ model
  // --------------------------------------------------------------------------

  ftq_info_t ftq_table[FtqDepth];

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_info
    assign info[slot] = ftq_table[info_ptr[slot].idx];
  end

  function automatic void randomize_ftq();
    for (int entry = 0; entry < FtqDepth; entry++) begin
      ftq_table[entry].window     = window_addr_t'({$urandom(), $urandom()});
      ftq_table[entry].start      = offset_t'($urandom_range(0, Parcels - 1));
      ftq_table[entry].end_parcel = parcel_t'($urandom_range(0, Parcels - 1));
      ftq_table[entry].final_end  = 1'b1;
      ftq_table[entry].taken      = 1'($urandom_range(0, 1));
      ftq_table[entry].cf         = cf_type_e'($urandom_range(0, 6));
      ftq_table[entry].target     = vaddr_t'({$urandom(), $urandom()});
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference of the rename form
  // --------------------------------------------------------------------------

  typedef struct {
    uq_uop_t uop;
    int      accept_cycle;
  } entry_t;

  entry_t expected        [$];
  int     cycle;
  int     errors;
  int     written;
  int     delivered;
  int     flushed;
  int     latency_checked;
  logic   check_latency;

  function automatic logic [63:0] widen(logic [VaWidth-1:0] addr);
    if ((context_value.satp.mode == SATP_BARE) || (context_value.priv == PRIV_M)) begin
      return {16'b0, addr};
    end
    return {{16{addr[VaWidth-1]}}, addr};
  endfunction

  function automatic rename_uop_t reference(uq_uop_t u);
    rename_uop_t        r;
    ftq_info_t          e;
    logic        [47:0] base;
    int                 last_parcel;

    e             = ftq_table[u.ftq.idx];
    base          = {e.window, 5'b0};
    r             = '0;
    r.uop         = u.uop;
    r.ftq         = u.ftq;
    r.pc          = widen(base + 48'(2 * int'(u.uop.offset)));
    r.pred_target = widen(e.target);
    r.vstate      = u.vstate;
    r.sp_delta    = u.sp_delta;
    if (u.uop.fuse != FUSE_NONE) begin
      last_parcel = int'(u.uop.offset2) + int'(u.uop.len32_2);
    end else begin
      last_parcel = int'(u.uop.offset) + int'(u.uop.len32);
    end
    r.entry_end  = u.uop.last && !((u.uop.cls == CLS_ALU) && (u.uop.op == OP_SP_SYNC)) &&
                   ((last_parcel & (Parcels - 1)) == int'(e.end_parcel));
    r.pred_taken = r.entry_end && e.taken;
    return r;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  logic       event_due;
  logic [3:0] event_rom;
  logic [3:0] event_decoder;
  logic [2:0] event_empty;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (uq_ready !== 1'b0) begin
        fail("queue ready in reset");
      end
      expected.delete();
      event_due = 1'b0;
    end else if (!program_mode) begin
      if (event_due) begin
        if ((uops_rom !== event_rom) || (uops_decoder !== event_decoder) ||
            (empty_slots !== event_empty)) begin
          fail($sformatf(
               "events rom %0d decoder %0d empty %0d, expected %0d %0d %0d",
               uops_rom,
               uops_decoder,
               empty_slots,
               event_rom,
               event_decoder,
               event_empty
               ));
        end
      end
      if ((uops_uop_cache !== '0) || (uops_loop !== '0)) begin
        fail("uop cache or loop events without a source");
      end

      event_due     = rename_ready;
      event_rom     = '0;
      event_decoder = '0;
      event_empty   = 3'(RenameWidth);

      // Rename transfer
      if (rename_ready) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot]) begin
            event_empty--;
            if (expected.size() == 0) begin
              fail($sformatf("slot %0d delivered with nothing expected", slot));
            end else begin
              entry_t      head;
              rename_uop_t want;
              head = expected.pop_front();
              want = reference(head.uop);
              if (head.uop.from_rom) begin
                event_rom++;
              end else begin
                event_decoder++;
              end
              if (rename_uop[slot] !== want) begin
                fail($sformatf(
                     "slot %0d id %0d: got pc %h taken %b target %h, expected id %0d pc %h taken %b target %h",
                     slot,
                     rename_uop[slot].uop.imm,
                     rename_uop[slot].pc,
                     rename_uop[slot].pred_taken,
                     rename_uop[slot].pred_target,
                     head.uop.uop.imm,
                     want.pc,
                     want.pred_taken,
                     want.pred_target
                     ));
              end
              if (check_latency) begin
                latency_checked++;
                if (cycle - head.accept_cycle != 1) begin
                  fail($sformatf(
                       "uop %0d took %0d cycles", head.uop.uop.imm, cycle - head.accept_cycle));
                end
              end
              delivered++;
            end
          end
        end
      end

      // Write transfer
      if (uq_ready && !flush_all) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (uq_valid[slot]) begin
            entry_t item;
            item.uop          = uq[slot];
            item.accept_cycle = cycle;
            expected.push_back(item);
            written++;
          end
        end
      end

      if (flush_all) begin
        flushed += expected.size();
        expected.delete();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  int next_id;

  function automatic uq_uop_t random_uop();
    uq_uop_t u;
    u               = '0;
    u.uop.cls       = uop_class_e'($urandom_range(0, 15));
    u.uop.op        = OpWidth'($urandom());
    u.uop.dst       = reg_t'($urandom());
    u.uop.src       = $bits(u.uop.src)'($urandom());
    u.uop.imm       = 32'(next_id);
    u.uop.offset    = offset_t'($urandom_range(0, Parcels) - 1);
    u.uop.len32     = 1'($urandom_range(0, 1));
    u.uop.fuse      = ($urandom_range(0, 3) == 0) ? fuse_kind_e'($urandom_range(1, 7)) : FUSE_NONE;
    u.uop.offset2   = (u.uop.fuse != FUSE_NONE) ? offset_t'($urandom_range(0, Parcels - 1)) : '0;
    u.uop.len32_2   = (u.uop.fuse != FUSE_NONE) ? 1'($urandom_range(0, 1)) : 1'b0;
    u.uop.last      = 1'($urandom_range(0, 1));
    u.uop.crack_idx = CrackWidth'($urandom());
    u.uop.crack_cnt = CrackWidth'($urandom());
    u.ftq.wrap      = 1'($urandom_range(0, 1));
    u.ftq.idx       = FtqIdxWidth'($urandom_range(0, FtqDepth - 1));
    u.vstate        = vstate_t'($urandom());
    u.sp_delta      = sp_delta_t'($urandom());
    u.from_rom      = ($urandom_range(0, 4) == 0);
    next_id++;
    return u;
  endfunction

  function automatic void clear_inputs();
    uq_valid = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      uq[slot] = '0;
    end
  endfunction

  task automatic new_group(int max_count);
    int count;
    count = $urandom_range(0, max_count);
    clear_inputs();
    for (int slot = 0; slot < count; slot++) begin
      uq_valid[slot] = 1'b1;
      uq[slot]       = random_uop();
    end
  endtask

  task automatic run_phase(int phase);
    int   ready_percent;
    int   write_percent;
    int   flush_percent;
    int   max_count;

    logic latency_phase;

    check_latency = 1'b0;
    latency_phase = 1'b0;
    max_count     = DeliverWidth;
    flush_percent = 0;
    unique case (phase % 4)
      0: begin
        ready_percent = 100;
        write_percent = 25;
        max_count     = RenameWidth;
        latency_phase = 1'b1;
      end
      1: begin
        ready_percent = 50;
        write_percent = 90;
        flush_percent = 1;
      end
      2: begin
        ready_percent = 10;
        write_percent = 100;
      end
      default: begin
        ready_percent = 90;
        write_percent = 70;
        flush_percent = 2;
      end
    endcase

    // Latency needs an empty queue; drain first
    if (latency_phase) begin
      clear_inputs();
      rename_ready = 1'b1;
      while (expected.size() != 0) begin
        @(negedge clk);
      end
      repeat (2) @(negedge clk);
    end

    // The context changes only after a back-end redirect, which flushes
    if (context_value.satp.mode != (((phase / 2) % 2 == 0) ? SATP_BARE : SATP_SV48)) begin
      @(negedge clk);
      clear_inputs();
      flush_all = 1'b1;
      @(negedge clk);
      flush_all               = 1'b0;
      context_value.satp.mode = ((phase / 2) % 2 == 0) ? SATP_BARE : SATP_SV48;
    end
    check_latency = latency_phase;

    for (int step = 0; step < PhaseCycles; step++) begin
      @(negedge clk);
      flush_all    = ($urandom_range(0, 99) < flush_percent);
      rename_ready = ($urandom_range(0, 99) < ready_percent);
      if (check_latency) begin
        // One group at a time, written only when the output stage is free
        if ((uq_valid == '0) && (rename_valid == '0) && ($urandom_range(
                0, 99
            ) < write_percent)) begin
          new_group(max_count);
        end else begin
          clear_inputs();
        end
      end else if ((uq_valid == '0) || uq_ready || flush_all) begin
        if ($urandom_range(0, 99) < write_percent) begin
          new_group(max_count);
        end else begin
          clear_inputs();
        end
      end
      if (phase == 5 && step == PhaseCycles / 2) begin
        // Reset in the middle of traffic, with a write in the first cycle after it
        rst_n = 1'b0;
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        new_group(DeliverWidth);
      end
    end
    @(negedge clk);
    clear_inputs();
    flush_all = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Loop programs
  // --------------------------------------------------------------------------

  // In program mode the testbench is the predictor, the FTQ and the delivery
  // paths. Expected uops are every allocated entry's uops in FTQ order; the
  // loop model decides from the program alone which entries may be locked,
  // where the replay must end and what the exit record holds.

  typedef enum int {
    KIND_PLAIN,
    KIND_ROM,
    KIND_SYNC,
    KIND_FAULT,
    KIND_DELTA,
    KIND_VTYPE,
    KIND_CARRY,
    KIND_FUSED,
    KIND_VSETVL
  } loop_kind_e;

  class prog_entry;
    ftq_info_t info;
    uq_uop_t   uops     [$];
    uq_uop_t   unfused  [$];
    int        fuse_kind;
    int        loop_id;
    int        body_index;
    int        iteration;
    logic      carry_out;
    logic      replayed;
    ftq_ptr_t  ptr;
    int        final_cycle;
    int        next_uop;
    int        written;
  endclass

  prog_entry pending       [$];
  prog_entry allocated     [$];
  ftq_ptr_t  head_ptr;
  ftq_ptr_t  tail_ptr;
  int        loop_serial;
  int        body_entries  [int];
  uq_uop_t   body_exit_uop [int][int];
  logic      body_carry    [int][int];
  logic      body_eligible [int];
  logic      body_strict   [int];
  logic      body_refused  [int];
  logic      body_late     [int];

  // A loop that the rules refuse in every pass leaves its head refused until
  // the next loop's first backward branch, which therefore arms nothing, and
  // that loop locks one or more iterations later
  logic      strict_next;
  logic      last_refused;

  // Path and FTQ-side state
  logic      path_enabled;
  ftq_ptr_t  path_ptr;
  int        path_uop;
  logic      must_lock;
  int        path_rate;
  int        stale_left;
  logic      group_pending;
  int        ready_percent_b;

  // Loop model state
  logic      model_locked;
  ftq_ptr_t  model_lock_ptr;
  int        model_loop;
  logic      model_exit_known;
  ftq_ptr_t  model_exit_ptr;
  ftq_ptr_t  stream_ptr;
  int        stream_taken;
  logic      disable_seen;
  logic      replay_seen;
  ftq_ptr_t  replay_last_ftq;
  int        locks;
  int        exits;
  int        replayed_uops;
  int        locked_loops  [int];
  int        flushes_in_replay;
  int        resets_in_replay;
  int        backpressure_replay;
  int        mid_body_exits;
  int        disable_exits;
  int        carry_moves;
  int        many_entries_locked;
  int        long_chains_refused;
  int        rename_loop;
  int        fuse_write_cycle;
  int        fuse_writes_replay;
  int        fuse_writes_before;
  logic      path_full;
  int        fill_loop;
  int        fill_from;
  int        fill_to;
  int        fill_first_cycle;
  int        fill_last_cycle;
  int        fill_slots;
  int        refused_fills;

  function automatic int ptr_distance(ftq_ptr_t from, ftq_ptr_t to);
    return int'(7'({to.wrap, to.idx} - {from.wrap, from.idx}));
  endfunction

  function automatic prog_entry entry_at(ftq_ptr_t ptr);
    int offset;
    offset = ptr_distance(head_ptr, ptr);
    if (offset < allocated.size()) begin
      return allocated[offset];
    end
    return null;
  endfunction

  // The replay compares three stream entries, so a body whose entries with
  // a carry-out, entries without uops included, run three or more in a row
  // is never locked
  function automatic logic short_chains(int id);
    int run;
    run = 0;
    for (int entry = 0; entry < body_carry[id].size(); entry++) begin
      run = body_carry[id][entry] ? run + 1 : 0;
      if (run >= LoopStream) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One instruction of a body: parcel offset, length and uop count
  typedef struct {
    int   offset;
    logic len32;
    int   uops;
  } inst_t;

  // Builds one iteration of a loop body as entries. Iterations differ only
  // by the state fields the kind changes.
  task automatic build_iteration(int id, int head_window, int head_start, int uops_total,
                                 int entries, loop_kind_e kind, int iteration,
                                 int exit_at, ref prog_entry body[$]);
    inst_t     insts      [$];
    int        entry_of   [$];
    int        entry_start[$];
    int        entry_end  [$];
    logic      carry_in   [$];
    int        count;
    int        extra;
    int        uop_index;
    int        special;
    vstate_t   loop_vstate;
    vstate_t   inner_vstate;
    sp_delta_t loop_delta;
    sp_delta_t inner_delta;

    // Instruction layout, one window per entry
    for (int entry = 0; entry < entries; entry++) begin
      int parcel;
      int last;
      entry_start.push_back((entry == 0) ? head_start : 0);
      carry_in.push_back(1'b0);
      parcel = (entry == 0) ? head_start : 0;
      if ((entry > 0) && (insts.size() > 0) && (entry_of[insts.size()-1] == entry)) begin
        parcel = 1;
        carry_in[entry] = 1'b1;
      end
      if (entries == 1) begin
        // Single window: a few instructions from the head to the branch
        int   total;
        total = (uops_total < 6) ? uops_total : 6;
        for (int index = 0; index < total; index++) begin
          inst_t inst;
          inst.offset = parcel;
          inst.len32  = ((id + index) % 3) != 0;
          inst.uops   = 1;
          insts.push_back(inst);
          entry_of.push_back(0);
          parcel += inst.len32 ? 2 : 1;
        end
        entry_end.push_back(parcel - 1);
        break;
      end
      last = (entry == entries - 1) ? 4 + (id % 9) : Parcels - 1;
      if (last < parcel) last = parcel;
      while (parcel <= last) begin
        inst_t inst;
        inst.offset = parcel;
        inst.len32  = ((id + parcel + entry) % 3) != 0;
        inst.uops   = 1;
        // Every entry but the last ends with a carried-out first half
        if ((kind == KIND_CARRY) && (entry < entries - 1) && (parcel + 1 >= last)) begin
          inst.len32 = (parcel == last);
        end
        if (parcel == last) begin
          if ((entry < entries - 1) && inst.len32) begin
            // Straddles into the next entry's window
            inst.offset = -1;
            insts.push_back(inst);
            entry_of.push_back(entry + 1);
            parcel = last + 2;
            continue;
          end
          inst.len32 = 1'b0;
        end
        if ((parcel + 1 == last) && (entry == entries - 1)) begin
          inst.len32 = 1'b1;
        end
        insts.push_back(inst);
        entry_of.push_back(entry);
        parcel += inst.len32 ? 2 : 1;
      end
      entry_end.push_back(last);
    end

    // Spread the uop count over the instructions as cracked uops
    count = insts.size();
    extra = uops_total - count;
    while (extra > 0) begin
      logic progress;
      progress = 1'b0;
      for (int index = 0; index < count - 1; index++) begin
        if ((extra > 0) && (insts[index].uops < 8)) begin
          insts[index].uops++;
          extra--;
          progress = 1'b1;
        end
      end
      if (!progress) begin
        insts[0].uops += extra;
        extra = 0;
      end
    end

    loop_vstate        = '0;
    loop_vstate.vtype  = vtype_t'(8'h12 + id % 16);
    inner_vstate       = loop_vstate;
    inner_vstate.vtype = vtype_t'(8'h43);
    loop_delta         = sp_delta_t'(16 * (id % 5));
    inner_delta        = loop_delta - sp_delta_t'(32);
    if (kind == KIND_DELTA) begin
      loop_delta = loop_delta + sp_delta_t'(8 * iteration);
      inner_delta = inner_delta + sp_delta_t'(8 * iteration);
    end
    if ((kind == KIND_VTYPE) && (iteration % 2 == 1)) begin
      loop_vstate.vtype = vtype_t'(8'h07);
    end

    for (int entry = 0; entry < entries; entry++) begin
      prog_entry item;
      item = new();
      item.info            = '0;
      item.info.window     = window_addr_t'(head_window + entry);
      item.info.start      = offset_t'(entry_start[entry]);
      item.info.end_parcel = parcel_t'(entry_end[entry]);
      item.info.taken      = (entry == entries - 1);
      item.info.cf         = (entry == entries - 1) ? CF_BRANCH : CF_NONE;
      item.info.target     = (entry == entries - 1) ? vaddr_t'(head_window * WindowBytes + 2 * head_start) :
                                                      vaddr_t'((head_window + entry + 1) * WindowBytes);
      item.loop_id         = id;
      item.body_index      = entry;
      item.iteration       = iteration;
      item.carry_out       = (entry < entries - 1) && carry_in[entry+1];
      item.replayed        = 1'b0;
      if ((exit_at >= 0) && (entry == exit_at)) begin
        // The prediction leaves the loop here, taken out of the window
        item.info.taken      = 1'b1;
        item.info.target     = vaddr_t'((head_window + 1000) * WindowBytes);
        item.loop_id         = -1;
      end
      body.push_back(item);
    end

    uop_index = 0;
    special   = (uops_total > 1) ? (id * 5) % (uops_total - 1) : -1;
    for (int inst = 0; inst < count; inst++) begin
      for (int part = 0; part < insts[inst].uops; part++) begin
        uq_uop_t uop;
        logic    inner;
        logic    unknown;
        uop               = '0;
        uop.uop.cls       = uop_class_e'(1 + (uop_index + id) % 9);
        uop.uop.op        = OpWidth'(100 + ((uop_index * 37 + id) % 200));
        uop.uop.dst       = reg_t'(uop_index * 11 + id);
        uop.uop.src       = $bits(uop.uop.src)'(uop_index * 977 + id * 13);
        uop.uop.imm       = 32'(id * 1000 + uop_index);
        uop.uop.offset    = offset_t'(insts[inst].offset);
        uop.uop.len32     = insts[inst].len32;
        uop.uop.last      = (part == insts[inst].uops - 1);
        uop.uop.crack_idx = CrackWidth'(part);
        uop.uop.crack_cnt = CrackWidth'(insts[inst].uops);
        if ((inst == count - 1) && uop.uop.last) begin
          uop.uop.cls = CLS_BRANCH;
          uop.uop.cf  = CF_BRANCH;
        end
        // Mid-body vtype and stack changes that return by the end
        inner = (uop_index > 0) && (uop_index < uops_total - 1) && (uop_index % 3 == 1) &&
                (id % 2 == 0);
        uop.vstate   = inner ? inner_vstate : loop_vstate;
        uop.sp_delta = inner ? inner_delta : loop_delta;
        // A vsetvl leaves the vtype of every later uop unknown
        unknown      = (kind == KIND_VSETVL) && (uop_index > special);
        if (unknown) begin
          uop.vstate.unknown = 1'b1;
          uop.vstate.tag     = vset_tag_t'(id);
        end
        if (uop_index == special) begin
          unique case (kind)
            KIND_ROM:   uop.from_rom = 1'b1;
            KIND_VSETVL: begin
              uop.uop.cls = CLS_VSET;
              uop.uop.op  = OP_VSETVL;
            end
            KIND_SYNC: begin
              uop.uop.cls = CLS_ALU;
              uop.uop.op  = OP_SP_SYNC;
              uop.uop.last = 1'b0;
            end
            KIND_FAULT: uop.uop.cls = CLS_FAULT;
            default: ;
          endcase
        end
        body[body.size()-entries+entry_of[inst]].uops.push_back(uop);
        uop_index++;
      end
    end

    // Pairs of one-uop instructions fused, the entry's last uop left alone.
    // The unfused uops are kept for entries allocated while the pair is off.
    if (kind == KIND_FUSED) begin
      int pairs;
      pairs = 0;
      for (int entry = body.size() - entries; entry < body.size(); entry++) begin
        uq_uop_t fused[$];
        uq_uop_t plain[$];
        int      index;
        plain = body[entry].uops;
        index = 0;
        while (index < plain.size()) begin
          if ((index + 2 < plain.size()) && (plain[index].uop.crack_cnt == CrackWidth'(1)) &&
              (plain[index+1].uop.crack_cnt == CrackWidth'(1)) &&
              (plain[index].uop.offset != offset_t'(-1)) &&
              (plain[index].vstate == plain[index+1].vstate) &&
              (plain[index].sp_delta == plain[index+1].sp_delta)) begin
            uq_uop_t pair;
            pair             = plain[index];
            pair.uop.fuse    = fuse_kind_e'(1 + id % 7);
            pair.uop.offset2 = plain[index+1].uop.offset;
            pair.uop.len32_2 = plain[index+1].uop.len32;
            fused.push_back(pair);
            pairs++;
            index += 2;
          end else begin
            fused.push_back(plain[index]);
            index++;
          end
        end
        body[entry].unfused   = plain;
        body[entry].uops      = fused;
        body[entry].fuse_kind = 1 + id % 7;
      end
      if (pairs == 0) begin
        fail($sformatf("loop %0d built without a fused pair", id));
      end
    end
  endtask

  // Queues a loop of the given iterations. A nonnegative exit_at ends the
  // last iteration at that body entry with a different prediction.
  task automatic add_loop(int uops_total, int entries, loop_kind_e kind, int iterations,
                          int exit_at);
    int id;
    int window;
    int start;
    loop_serial++;
    id     = loop_serial;
    window = 4096 + ($urandom_range(0, 1 << 20) << 4);
    start  = (entries == 1) ? $urandom_range(0, 3) : $urandom_range(0, Parcels - 2);
    body_entries[id]  = entries;
    body_strict[id]   = strict_next;
    body_late[id]     = last_refused;
    strict_next       = 1'b0;
    for (int iteration = 0; iteration < iterations; iteration++) begin
      prog_entry body[$];
      int        cut;
      int        total;
      cut = ((iteration == iterations - 1) && (exit_at > 0) && (exit_at < entries)) ? exit_at : -1;
      build_iteration(id, window, start, uops_total, entries, kind, iteration, cut, body);
      total = 0;
      foreach (body[entry]) total += body[entry].uops.size();
      if (iteration == 0) begin
        foreach (body[entry]) begin
          body_exit_uop[id][entry] = body[entry].uops[body[entry].uops.size()-1];
          body_carry[id][entry]    = body[entry].carry_out;
        end
        body_eligible[id] = (kind inside {KIND_PLAIN, KIND_CARRY, KIND_FUSED}) &&
                            (total <= LoopMaxUops) &&
                            short_chains(id);
        body_refused[id]  = (kind inside {KIND_ROM, KIND_FAULT, KIND_DELTA, KIND_VTYPE, KIND_VSETVL}) ||
                            (total > LoopMaxUops) || !short_chains(id);
        last_refused      = body_refused[id];
        if ((uops_total >= 60) && (total != uops_total)) begin
          fail($sformatf("loop %0d built with %0d uops, asked %0d", id, total, uops_total));
        end
      end
      for (int entry = 0; entry < body.size(); entry++) begin
        pending.push_back(body[entry]);
        if (cut == entry) begin
          break;
        end
      end
    end
  endtask

  // Builds one iteration of a loop of many short entries. Entry k holds
  // uops[k] one-uop instructions and ends with a taken jump to the next
  // entry, the last one back to the head. An entry with empty[k] set is led
  // by an entry without uops, whose window holds only the first half of
  // entry k's first instruction.
  function automatic void build_chain_iteration(int id, int head_window, int uops[$],
                                                logic empty[$], int iteration, int exit_at,
                                                ref prog_entry body[$]);
    vstate_t   loop_vstate;
    sp_delta_t loop_delta;
    int        first;
    int        uop_index;

    loop_vstate       = '0;
    loop_vstate.vtype = vtype_t'(8'h21 + id % 16);
    loop_delta        = sp_delta_t'(16 * (id % 7));
    first             = body.size();
    uop_index         = 0;

    foreach (uops[entry]) begin
      prog_entry item;
      int        window;
      int        parcel;
      int        next;
      int        next_window;
      int        next_address;

      window      = head_window + 2 * entry + 1;
      next        = (entry + 1) % uops.size();
      next_window = head_window + 2 * next + 1;
      next_address = empty[next] ? (next_window - 1) * WindowBytes + 2 * (Parcels - 1) :
                                   next_window * WindowBytes + 4;

      if (empty[entry]) begin
        item                 = new();
        item.info            = '0;
        item.info.window     = window_addr_t'(window - 1);
        item.info.start      = offset_t'(Parcels - 1);
        item.info.end_parcel = parcel_t'(Parcels - 1);
        item.info.target     = vaddr_t'(window * WindowBytes);
        item.loop_id         = id;
        item.body_index      = body.size() - first;
        item.iteration       = iteration;
        item.carry_out       = 1'b1;
        item.replayed        = 1'b0;
        body.push_back(item);
      end

      item                 = new();
      item.info            = '0;
      item.info.window     = window_addr_t'(window);
      item.info.start      = offset_t'(empty[entry] ? 0 : 2);
      item.info.taken      = 1'b1;
      item.info.cf         = CF_BRANCH;
      item.info.target     = vaddr_t'(next_address);
      item.loop_id         = id;
      item.body_index      = body.size() - first;
      item.iteration       = iteration;
      item.carry_out       = 1'b0;
      item.replayed        = 1'b0;
      if ((exit_at >= 0) && (item.body_index == exit_at)) begin
        item.info.target = vaddr_t'((head_window + 4000) * WindowBytes);
        item.loop_id     = -1;
      end

      parcel = empty[entry] ? -1 : 2;
      for (int index = 0; index < uops[entry]; index++) begin
        uq_uop_t uop;
        uop               = '0;
        uop.uop.cls       = uop_class_e'(1 + (uop_index + id) % 9);
        uop.uop.op        = OpWidth'(100 + ((uop_index * 41 + id) % 200));
        uop.uop.dst       = reg_t'(uop_index * 7 + id);
        uop.uop.src       = $bits(uop.uop.src)'(uop_index * 983 + id * 17);
        uop.uop.imm       = 32'(id * 1000 + uop_index);
        uop.uop.offset    = offset_t'(parcel);
        uop.uop.len32     = (parcel < 0) || (((id + index) % 2) == 0);
        uop.uop.last      = 1'b1;
        uop.uop.crack_cnt = CrackWidth'(1);
        if (index == uops[entry] - 1) begin
          uop.uop.cls          = CLS_BRANCH;
          uop.uop.cf           = CF_BRANCH;
          item.info.end_parcel = parcel_t'(parcel + int'(uop.uop.len32));
        end
        uop.vstate   = loop_vstate;
        uop.sp_delta = loop_delta;
        item.uops.push_back(uop);
        parcel += uop.uop.len32 ? 2 : 1;
        uop_index++;
      end
      body.push_back(item);
    end
  endfunction

  // Queues a loop of many short entries, as add_loop does
  task automatic add_chain_loop(int uops[$], logic empty[$], int iterations, int exit_at);
    int id;
    int window;
    loop_serial++;
    id     = loop_serial;
    window = 4096 + ($urandom_range(0, 1 << 16) << 8);
    body_strict[id] = strict_next;
    body_late[id]   = last_refused;
    strict_next     = 1'b0;
    for (int iteration = 0; iteration < iterations; iteration++) begin
      prog_entry body[$];
      int        cut;
      int        total;
      cut = (iteration == iterations - 1) ? exit_at : -1;
      build_chain_iteration(id, window, uops, empty, iteration, cut, body);
      if (iteration == 0) begin
        total = 0;
        foreach (body[entry]) total += body[entry].uops.size();
        body_entries[id]  = body.size();
        // An entry without uops takes the state of the closing entry
        foreach (body[entry]) begin
          body_exit_uop[id][entry] = body[body.size()-1].uops[0];
          if (body[entry].uops.size() != 0) begin
            body_exit_uop[id][entry] = body[entry].uops[body[entry].uops.size()-1];
          end
          body_carry[id][entry] = body[entry].carry_out;
        end
        body_eligible[id] = (total <= LoopMaxUops) && short_chains(id);
        body_refused[id]  = !body_eligible[id];
        last_refused      = body_refused[id];
      end
      for (int entry = 0; entry < body.size(); entry++) begin
        pending.push_back(body[entry]);
        if ((cut >= 0) && (body[entry].body_index == cut)) begin
          break;
        end
      end
    end
  endtask

  // Straight code of more than a body's worth of uops lets detection give up
  // any older loop, so the next loop's lock point is the start of its fourth
  // iteration.

  task automatic add_idle_code();
    int total;
    total = 0;
    while (total <= LoopMaxUops) begin
      add_straight(1);
      total += pending[pending.size()-1].uops.size();
    end
    strict_next = 1'b1;
  endtask

  // Straight code after a loop, in windows of its own
  task automatic add_straight(int entries);
    int window;
    window = 8 + ($urandom_range(0, 1 << 20) << 4) + 2048;
    for (int entry = 0; entry < entries; entry++) begin
      prog_entry item;
      int        uops;
      item                 = new();
      item.info            = '0;
      item.info.window     = window_addr_t'(window + entry);
      item.info.start      = '0;
      item.info.end_parcel = parcel_t'(Parcels - 1);
      item.info.target     = vaddr_t'((window + entry + 1) * WindowBytes);
      item.loop_id         = -1;
      item.carry_out       = 1'b0;
      item.replayed        = 1'b0;
      uops                 = $urandom_range(1, 10);
      for (int index = 0; index < uops; index++) begin
        uq_uop_t uop;
        uop            = '0;
        uop.uop.cls    = uop_class_e'($urandom_range(1, 9));
        uop.uop.op     = OpWidth'($urandom_range(12, 300));
        uop.uop.imm    = 32'(500000 + next_id);
        uop.uop.offset = offset_t'(index);
        uop.uop.last   = 1'b1;
        uop.vstate     = vstate_t'($urandom());
        uop.sp_delta   = sp_delta_t'($urandom());
        uop.from_rom   = ($urandom_range(0, 5) == 0);
        next_id++;
        item.uops.push_back(uop);
      end
      pending.push_back(item);
    end
  endtask

  // --------------------------------------------------------------------------
  // Predictor, FTQ and paths
  // --------------------------------------------------------------------------

  function automatic void allocate_entries();
    for (int count = 0; count < 3; count++) begin
      prog_entry item;
      if ((pending.size() == 0) || (allocated.size() >= FtqDepth - 3)) begin
        return;
      end
      item             = pending.pop_front();
      if ((item.fuse_kind != 0) && (cfg.fusion_off || cfg.fuse_pair_off[item.fuse_kind-1])) begin
        item.uops = item.unfused;
      end
      item.ptr         = tail_ptr;
      item.final_cycle = cycle + $urandom_range(0, 2);
      item.next_uop    = 0;
      item.written     = 0;
      for (int index = 0; index < item.uops.size(); index++) begin
        item.uops[index].ftq = tail_ptr;
      end
      item.info.final_end = 1'b0;
      ftq_table[tail_ptr.idx] = item.info;
      allocated.push_back(item);
      tail_ptr = ftq_inc(tail_ptr, 1);
    end
  endfunction

  function automatic void mark_final();
    foreach (allocated[index]) begin
      if ((cycle >= allocated[index].final_cycle) && !allocated[index].info.final_end) begin
        allocated[index].info.final_end  = 1'b1;
        ftq_table[allocated[index].ptr.idx] = allocated[index].info;
      end
    end
  endfunction

  // Entries whose uops have all reached rename retire from the head. An
  // entry without uops retires with the entry after it.
  function automatic void retire_entries();
    while ((allocated.size() > 0) && (allocated[0].next_uop == allocated[0].uops.size())) begin
      if ((allocated[0].uops.size() == 0) &&
          ((allocated.size() < 2) || (allocated[1].next_uop != allocated[1].uops.size()))) begin
        return;
      end
      void'(allocated.pop_front());
      head_ptr = ftq_inc(head_ptr, 1);
    end
  endfunction

  function automatic void drive_path_group();
    int slots;
    clear_inputs();
    slots = path_full ? path_rate : $urandom_range(0, path_rate);
    for (int slot = 0; slot < slots; slot++) begin
      prog_entry item;
      item = entry_at(path_ptr);
      while ((item != null) && item.info.final_end && (item.uops.size() == 0)) begin
        path_ptr = ftq_inc(path_ptr, 1);
        item     = entry_at(path_ptr);
      end
      if ((item == null) || !item.info.final_end) break;
      uq_valid[slot] = 1'b1;
      uq[slot]       = item.uops[path_uop];
      path_uop++;
      if (path_uop == item.uops.size()) begin
        path_ptr = ftq_inc(path_ptr, 1);
        path_uop = 0;
      end
    end
  endfunction

  function automatic void drive_stream();
    lb_entry_valid = '0;
    for (int index = 0; index < LoopStream; index++) begin
      prog_entry item;
      lb_entry[index] = '0;
      if (model_locked && !model_exit_known) begin
        item = entry_at(ftq_inc(stream_ptr, (FtqIdxWidth + 1)'(index)));
        if ((item != null) && ((index == 0) || lb_entry_valid[index-1])) begin
          lb_entry_valid[index]        = 1'b1;
          lb_entry[index].ftq          = item.ptr;
          lb_entry[index].window       = item.info.window;
          lb_entry[index].start        = item.info.start;
          lb_entry[index].end_parcel   = item.info.end_parcel;
          lb_entry[index].taken        = item.info.taken;
          lb_entry[index].target       = item.info.target;
          lb_entry[index].final_end    = item.info.final_end;
        end
      end
    end
  endfunction

  // Walks the allocated entries from the lock point to the first one that
  // the locked body does not predict, ahead of their retirement
  ftq_ptr_t walk_ptr;
  int       walk_index;
  logic     walk_done;

  function automatic void walk_entries();
    while (model_locked && !walk_done) begin
      prog_entry item;
      item = entry_at(walk_ptr);
      if (item == null) return;
      if ((item.loop_id != model_loop) ||
          (item.body_index != walk_index % body_entries[model_loop])) begin
        walk_done = 1'b1;
        return;
      end
      walk_ptr = ftq_inc(walk_ptr, 1);
      walk_index++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Program checker
  // --------------------------------------------------------------------------

  logic [3:0] event_loop;
  logic       event_due_b;
  logic [3:0] event_rom_b;
  logic [3:0] event_decoder_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_due_b = 1'b0;
      if ((lb_lock_valid !== 1'b0) || (lb_exit_valid !== 1'b0) || (lb_active !== 1'b0)) begin
        fail("loop buffer outputs active in reset");
      end
    end else if (program_mode) begin
      if (event_due_b) begin
        if ((uops_loop !== event_loop) || (uops_rom !== event_rom_b) ||
            (uops_decoder !== event_decoder_b)) begin
          fail($sformatf("events loop %0d rom %0d decoder %0d, expected %0d %0d %0d", uops_loop,
                         uops_rom, uops_decoder, event_loop, event_rom_b, event_decoder_b));
        end
      end
      event_due_b     = rename_ready;
      event_loop      = '0;
      event_rom_b     = '0;
      event_decoder_b = '0;

      // Rename transfer against the program order
      if (rename_ready && !flush_all) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot]) begin
            prog_entry   item;
            int          index;
            rename_uop_t want;
            logic        replayed;
            item  = null;
            index = 0;
            while ((index < allocated.size()) &&
                   (allocated[index].next_uop == allocated[index].uops.size())) begin
              index++;
            end
            if (index < allocated.size()) item = allocated[index];
            if (item == null) begin
              fail($sformatf("slot %0d delivered with nothing expected", slot));
            end else begin
              want = reference(item.uops[item.next_uop]);
              if (rename_uop[slot] !== want) begin
                fail($sformatf(
                     "slot %0d: got id %0d ftq %0d pc %h, expected id %0d ftq %0d pc %h",
                     slot, rename_uop[slot].uop.imm, rename_uop[slot].ftq, rename_uop[slot].pc,
                     want.uop.imm, want.ftq, want.pc));
              end
              replayed = item.replayed || (model_locked && !model_exit_known);
              if (replayed) begin
                event_loop++;
                replayed_uops++;
              end else if (item.uops[item.next_uop].from_rom) begin
                event_rom_b++;
              end else begin
                event_decoder_b++;
              end
              if ((item.loop_id == fill_loop) && (item.iteration >= fill_from) &&
                  (item.iteration <= fill_to)) begin
                if (fill_slots == 0) fill_first_cycle = cycle;
                fill_last_cycle = cycle;
                fill_slots++;
              end
              item.next_uop++;
              rename_loop = item.loop_id;
              delivered++;
            end
          end
        end
      end

      // Path writes
      group_pending = (uq_valid != '0) && !uq_ready && !flush_all;

      // Lock point must start an iteration of a lockable loop after at
      // least three iterations were seen
      if (lb_lock_valid) begin
        prog_entry item;
        item = entry_at(lb_lock_ftq);
        locks++;
        if (model_locked) begin
          fail("lock while locked");
        end else if (item == null) begin
          fail($sformatf("lock at entry %0d that is not allocated", lb_lock_ftq));
        end else begin
          if ((item.loop_id < 0) || !body_eligible[item.loop_id] || (item.body_index != 0) ||
              (item.iteration < 3) ||
              (body_strict[item.loop_id] && must_lock && !body_late[item.loop_id] &&
               (item.iteration != 3)) ||
              (body_late[item.loop_id] && (item.iteration < 4))) begin
            fail($sformatf("lock at entry %0d: loop %0d index %0d iteration %0d eligible %0b",
                           lb_lock_ftq, item.loop_id, item.body_index, item.iteration,
                           (item.loop_id >= 0) ? body_eligible[item.loop_id] : 1'b0));
          end
          // The paths are restored to the state after the closing branch
          begin
            uq_uop_t closing_uop;
            closing_uop = body_exit_uop[item.loop_id][body_entries[item.loop_id]-1];
            if ((lb_lock_vstate !== closing_uop.vstate) ||
                (lb_lock_sp_delta !== closing_uop.sp_delta)) begin
              fail($sformatf("lock state vstate %h delta %0d, expected %h %0d", lb_lock_vstate,
                             lb_lock_sp_delta, closing_uop.vstate, closing_uop.sp_delta));
            end
          end
          model_locked     = 1'b1;
          model_lock_ptr   = lb_lock_ftq;
          model_loop       = item.loop_id;
          model_exit_known = 1'b0;
          stream_ptr       = lb_lock_ftq;
          stream_taken     = 0;
          walk_ptr         = lb_lock_ftq;
          walk_index       = 0;
          walk_done        = 1'b0;
          walk_entries();
          disable_seen     = 1'b0;
          replay_seen      = 1'b0;
          locked_loops[item.loop_id] = 1;
        end
      end

      if (model_locked && cfg.loop_buffer_off) begin
        disable_seen = 1'b1;
      end

      // A fusion disable bit that turns on ends the replay as the disable
      // bit does. A write up to three cycles before the lock pulse can still
      // meet the lock.
      if (model_locked && (cycle - fuse_write_cycle <= 3)) begin
        disable_seen = 1'b1;
      end

      // While the disable bit is set, the replay ends at an entry boundary
      // after an entry without a carry-out, so it takes no entry there. The
      // replay is inside an entry once a uop of that entry was presented.
      if (model_locked && !model_exit_known) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot]) begin
            replay_seen     = 1'b1;
            replay_last_ftq = rename_uop[slot].ftq;
          end
        end
        if (cfg.loop_buffer_off && (lb_entry_take != '0) &&
            !(replay_seen && (replay_last_ftq == stream_ptr)) &&
            !body_carry[model_loop][(stream_taken + body_entries[model_loop] - 1) %
                                    body_entries[model_loop]]) begin
          fail($sformatf("entry %0d taken at a boundary with the disable bit set", stream_ptr));
        end
      end

      // Entries taken from the stream are the locked body in order
      if (lb_entry_take != '0) begin
        if (!model_locked || model_exit_known) begin
          fail("stream entry taken without a lock");
        end
        for (int index = 0; index < int'(lb_entry_take); index++) begin
          prog_entry item;
          item = entry_at(stream_ptr);
          if ((index >= LoopStream) || !lb_entry_valid[index] || (item == null) ||
              !item.info.final_end || (item.loop_id != model_loop) ||
              (item.body_index != stream_taken % body_entries[model_loop])) begin
            fail($sformatf("stream entry %0d taken out of the locked body", stream_ptr));
          end
          stream_ptr = ftq_inc(stream_ptr, 1);
          stream_taken++;
        end
      end

      // Exit record from the program
      if (lb_exit_valid) begin
        ftq_ptr_t  want_ptr;
        exits++;
        if (!model_locked || model_exit_known) begin
          fail("exit without a lock");
        end else begin
          walk_entries();
          want_ptr = walk_ptr;
          if (!walk_done && !disable_seen) begin
            fail("exit before the differing entry was allocated");
          end

          // The replay ends before a chain of entries with a carry-out
          begin
            int index;
            index = walk_index;
            while ((index > 0) &&
                   body_carry[model_loop][(index - 1) % body_entries[model_loop]]) begin
              index--;
              want_ptr = ftq_inc(want_ptr, 7'h7f);
              carry_moves++;
            end
          end
          if (disable_seen) begin
            disable_exits++;
            if ((ptr_distance(model_lock_ptr, lb_exit.ftq) >
                 ptr_distance(model_lock_ptr, want_ptr)) || (lb_exit.ftq != stream_ptr)) begin
              fail($sformatf("disable exit at %0d, stream at %0d, differing entry %0d",
                             lb_exit.ftq, stream_ptr, want_ptr));
            end
          end else if (lb_exit.ftq != want_ptr) begin
            fail($sformatf("exit at %0d, expected %0d", lb_exit.ftq, want_ptr));
          end
          // The last replayed entry is the body entry before the exit, or
          // the closing entry when nothing was replayed
          begin
            int      index;
            uq_uop_t last_uop;
            logic    last_carry;
            index      = (stream_taken + body_entries[model_loop] - 1) % body_entries[model_loop];
            last_uop   = body_exit_uop[model_loop][index];
            last_carry = body_carry[model_loop][index];
            if (lb_exit.ftq != stream_ptr) begin
              fail($sformatf("exit at %0d, stream taken to %0d", lb_exit.ftq, stream_ptr));
            end
            if ((lb_exit.carry_out !== last_carry) || (lb_exit.vstate !== last_uop.vstate) ||
                (lb_exit.sp_delta !== last_uop.sp_delta)) begin
              fail($sformatf("exit record carry %0b vstate %h delta %0d, expected %0b %h %0d",
                             lb_exit.carry_out, lb_exit.vstate, lb_exit.sp_delta, last_carry,
                             last_uop.vstate, last_uop.sp_delta));
            end
            if (index != body_entries[model_loop] - 1) mid_body_exits++;
          end
          model_exit_known = 1'b1;
          model_exit_ptr   = lb_exit.ftq;
          // Entries before the exit still in flight were all replayed
          foreach (allocated[index]) begin
            int distance;
            distance = ptr_distance(allocated[index].ptr, lb_exit.ftq);
            if ((distance > 0) && (distance < FtqDepth)) allocated[index].replayed = 1'b1;
          end
        end
      end

      if (lb_active && !rename_ready && model_locked && !model_exit_known) begin
        backpressure_replay++;
      end

      if (flush_all) begin
        if (lb_active) flushes_in_replay++;
        model_locked  = 1'b0;
        group_pending = 1'b0;
        allocated.delete();
        head_ptr = tail_ptr;
      end

      retire_entries();
    end
  end

  // The model is done with a lock once the exit's entries drain
  always @(negedge clk) begin
    if (program_mode && model_locked && model_exit_known && !lb_active) begin
      model_locked = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Program driver
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (program_mode && rst_n) begin
      mark_final();
      allocate_entries();
      walk_entries();

      // FTQ side of the lock: a few cycles of dropped path, then stop
      if (lb_lock_valid) begin
        stale_left   = $urandom_range(0, 3);
        path_enabled = 1'b0;
      end
      if (lb_exit_valid) begin
        path_enabled = 1'b1;
        stale_left   = 0;
        path_ptr     = lb_exit.ftq;
        path_uop     = 0;
      end

      if (!group_pending) begin
        if (path_enabled || (stale_left > 0)) begin
          drive_path_group();
        end else begin
          clear_inputs();
        end
        if (stale_left > 0) begin
          stale_left--;
        end
      end
      path_idle = !path_enabled && (stale_left == 0) && !group_pending && (uq_valid == '0);
      rename_ready = ($urandom_range(0, 99) < ready_percent_b);
      drive_stream();
    end
  end

  // Restarts the program after a flush or a reset: everything allocated is
  // gone, and the path starts at the new tail
  task automatic restart_program();
    allocated.delete();
    pending.delete();
    head_ptr      = tail_ptr;
    path_enabled  = 1'b1;
    path_ptr      = tail_ptr;
    path_uop      = 0;
    stale_left    = 0;
    group_pending = 1'b0;
    model_locked  = 1'b0;
    last_refused  = 1'b0;
  endtask

  task automatic flush_now();
    @(negedge clk);
    flush_all = 1'b1;
    clear_inputs();
    @(posedge clk);
    #1;
    restart_program();
    @(negedge clk);
    flush_all = 1'b0;
  endtask

  // Runs until the queued program has reached rename or the budget ends
  task automatic run_program(int budget);
    int start;
    start = cycle;
    while ((pending.size() != 0) || (allocated.size() != 0)) begin
      @(negedge clk);
      if (cycle - start > budget) begin
        fail($sformatf("program not done after %0d cycles (%0d pending, %0d allocated)", budget,
                       pending.size(), allocated.size()));
        restart_program();
        flush_now();
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic expect_locked(int id, logic want, string what);
    logic seen;
    seen = locked_loops.exists(id);
    if (must_lock && (seen !== want)) begin
      fail($sformatf("%s: loop %0d locked %0b, expected %0b", what, id, seen, want));
    end
  endtask

  // --------------------------------------------------------------------------
  // Loop scenarios
  // --------------------------------------------------------------------------

  // Finishes a flush or reset that a disabled branch left half done
  task automatic settle();
    if (flush_all || !rst_n) begin
      @(posedge clk);
      #1;
      restart_program();
      clear_inputs();
      @(negedge clk);
      flush_all = 1'b0;
      rst_n     = 1'b1;
    end
  endtask

  task automatic wait_active(int budget);
    for (int count = 0; (count < budget) && !lb_active; count++) begin
      @(negedge clk);
    end
  endtask

  task automatic scenario_lock_sizes();
    int sizes[$] = '{3, 5, 6, 7, 12, 17, 24, 40, 63, 64, 65, 70};
    $display("cycle %0d: %m", cycle);
    foreach (sizes[index]) begin
      int entries;
      entries = (sizes[index] < 12) ? 1 : 1 + (sizes[index] / 20);
      add_idle_code();
      add_loop(sizes[index], entries, KIND_PLAIN, 14, -1);
      add_straight(3);
      run_program(6000);
      $display("size %0d locked %0b", sizes[index], locked_loops.exists(loop_serial));
      expect_locked(loop_serial, sizes[index] <= LoopMaxUops,
                    $sformatf("loop of %0d uops", sizes[index]));
    end
  endtask

  // Bodies of more than 16 entries, entries without uops among them, up to
  // the 128 entries of a 64-uop body of one-uop entries each led by one
  task automatic scenario_many_entries();
    int   shapes;
    $display("cycle %0d: %m", cycle);
    shapes = 7;
    for (int shape = 0; shape < shapes; shape++) begin
      int   uops[$];
      logic empty[$];
      int   total;
      int   exit_at;
      int   entries;
      exit_at = -1;
      unique case (shape)
        // 64 uops in 21 entries of three or four
        0: for (int entry = 0; entry < 21; entry++) begin
          uops.push_back((entry == 7) ? 4 : 3);
          empty.push_back(1'b0);
        end
        // 64 uops in 64 entries of one
        1: for (int entry = 0; entry < 64; entry++) begin
          uops.push_back(1);
          empty.push_back(1'b0);
        end
        // 64 uops in 48 entries, every other entry of two led by one without uops
        2: for (int entry = 0; entry < 32; entry++) begin
          uops.push_back(2);
          empty.push_back(entry % 2 == 1);
        end
        // 64 uops in 128 entries, the largest count, the head without uops
        3: for (int entry = 0; entry < 64; entry++) begin
          uops.push_back(1);
          empty.push_back(1'b1);
        end
        // 65 uops in 40 entries, never locked
        4: for (int entry = 0; entry < 40; entry++) begin
          uops.push_back((entry < 25) ? 2 : 1);
          empty.push_back(entry % 3 == 0);
        end
        // Left inside the last iteration, at an entry led by one without uops
        5: begin
          for (int entry = 0; entry < 20; entry++) begin
            uops.push_back(1 + entry % 3);
            empty.push_back(entry % 4 == 2);
          end
          exit_at = 17;
        end
        default: begin
          for (int entry = 0; entry < 24; entry++) begin
            uops.push_back(2);
            empty.push_back(entry % 5 == 1);
          end
          exit_at = 9;
        end
      endcase
      total = 0;
      foreach (uops[entry]) total += uops[entry];
      add_idle_code();
      add_chain_loop(uops, empty, 7, exit_at);
      add_straight(3);
      run_program(20000);
      entries = body_entries[loop_serial];
      $display("body of %0d uops in %0d entries locked %0b", total, entries,
               locked_loops.exists(loop_serial));
      expect_locked(loop_serial, total <= LoopMaxUops,
                    $sformatf("body of %0d uops in %0d entries", total, entries));
      if (locked_loops.exists(loop_serial) && (entries > many_entries_locked)) begin
        many_entries_locked = entries;
      end
    end
  endtask

  task automatic scenario_never_locked();
    loop_kind_e kinds[$] = '{KIND_ROM, KIND_SYNC, KIND_FAULT, KIND_DELTA, KIND_VTYPE, KIND_VSETVL};
    $display("cycle %0d: %m", cycle);
    foreach (kinds[index]) begin
      add_straight(1);
      add_loop(9 + 4 * index, 1 + index % 3, kinds[index], 12, -1);
      add_straight(2);
      run_program(6000);
      if (locked_loops.exists(loop_serial)) begin
        fail($sformatf("%s loop locked", kinds[index].name()));
      end
    end
  endtask

  // Loops that the rules refuse in every pass, from paths of eight uops per
  // cycle with rename always ready. Detection must keep their heads and
  // leave their groups uncut, so that from the seventh iteration to the
  // third last rename is filled at least 5.6 of 6 slots per cycle.
  task automatic scenario_refused_fill();
    loop_kind_e kinds  [$] = '{KIND_PLAIN, KIND_PLAIN, KIND_ROM, KIND_FAULT, KIND_DELTA, KIND_VTYPE,
                               KIND_VSETVL, KIND_CARRY};
    int         uops   [$] = '{65, 130, 25, 19, 31, 40, 27, 0};
    int         entries[$] = '{4, 7, 2, 1, 3, 2, 2, 4};
    int         iterations;
    string      name;
    $display("cycle %0d: %m", cycle);
    iterations = 24;
    path_full  = 1'b1;

    // Blocks of 12 to 15 uops, each ending with a taken jump to the next
    for (int shape = 0; shape < 2; shape++) begin
      int   blocks[$];
      logic empty [$];
      blocks = (shape == 0) ? '{12, 13, 14, 15, 12, 13, 14, 12} : '{12, 13, 14, 15, 12, 12, 12};
      foreach (blocks[index]) empty.push_back(1'b0);
      add_straight(1);
      add_chain_loop(blocks, empty, iterations, -1);
      measure_refused_fill(iterations, $sformatf("%0d blocks", blocks.size()));
    end

    foreach (kinds[index]) begin
      add_straight(1);
      add_loop(uops[index], entries[index], kinds[index], iterations, -1);
      measure_refused_fill(iterations, kinds[index].name());
    end
    fill_loop = -1;
    path_full = 1'b0;
  endtask

  // Runs the last queued loop and checks its fill from the seventh
  // iteration to the third last
  task automatic measure_refused_fill(int iterations, string name);
    real fill;
    fill_loop  = loop_serial;
    fill_from  = 6;
    fill_to    = iterations - 3;
    fill_slots = 0;
    add_straight(2);
    run_program(8000);
    expect_locked(loop_serial, 1'b0, $sformatf("refused loop, %s", name));
    fill = (fill_slots == 0) ? 0.0 : real'(fill_slots) / real'(fill_last_cycle - fill_first_cycle + 1);
    $display("refused loop, %s, %0d uops: %0.3f of 6 rename slots per cycle", name,
             fill_slots / (fill_to - fill_from + 1), fill);
    if (fill < 5.6) begin
      fail($sformatf("refused loop, %s: %0.3f of 6 rename slots per cycle, at least 5.6 expected", name,
                     fill));
    end
    refused_fills++;
  endtask

  // Bodies whose entries all end with a carried-out first half but the
  // last: chains of two lock and are left before the chain, longer ones
  // never lock and are delivered by the paths
  task automatic scenario_carry_chains();
    $display("cycle %0d: %m", cycle);
    for (int round = 0; round < 8; round++) begin
      int chain;
      int exit_at;
      chain   = 2 + round % 4;
      exit_at = ((chain == 2) && (round >= 4)) ? 2 : -1;
      add_idle_code();
      add_loop(0, chain + 1, KIND_CARRY, 12, exit_at);
      add_straight(3);
      run_program(8000);
      $display("carry chain of %0d entries locked %0b", chain, locked_loops.exists(loop_serial));
      expect_locked(loop_serial, chain < LoopStream, $sformatf("carry chain of %0d", chain));
      if (chain >= LoopStream) begin
        long_chains_refused++;
      end
    end
  endtask

  task automatic scenario_mid_body_exit();
    $display("cycle %0d: %m", cycle);
    for (int round = 0; round < 12; round++) begin
      int entries;
      entries = 2 + round % 3;
      add_straight(1);
      add_loop(10 * entries + round, entries, KIND_PLAIN, 10 + round % 4, 1 + round % (entries - 1));
      add_straight(2);
      run_program(8000);
      expect_locked(loop_serial, 1'b1, "loop with a mid-body exit");
    end
  endtask

  task automatic scenario_flushes(int positions);
    $display("cycle %0d: %m", cycle);
    for (int position = 0; position < positions; position++) begin
      int id;
      add_straight(1);
      add_loop(6 + position % 30, 1 + position % 3, KIND_PLAIN, 40, -1);
      id = loop_serial;
      add_straight(2);
      fork
        begin
          wait_active(4000);
          repeat (position) @(negedge clk);
          flush_now();
        end
        run_program(8000);
      join_any
      disable fork;
      settle();
      run_program(8000);
    end
  endtask

  task automatic scenario_disable();
    $display("cycle %0d: %m", cycle);
    // Later rounds take bodies of two and three entries, whose carried
    // instructions put entry boundaries after a carry-out and after none
    for (int round = 0; round < 18; round++) begin
      add_straight(1);
      add_loop(12 + (round % 6) * 5, (round < 6) ? 1 + round % 3 : 2 + round % 2, KIND_PLAIN, 30,
               -1);
      add_straight(2);
      fork
        begin
          wait_active(4000);
          repeat ($urandom_range(0, 20)) @(negedge clk);
          cfg.loop_buffer_off = 1'b1;
          repeat (40) @(negedge clk);
          cfg.loop_buffer_off = 1'b0;
        end
        run_program(8000);
      join
      run_program(8000);
      expect_locked(loop_serial, 1'b1, "loop before a disable");
    end

    // Off before the loop is seen: never locked
    cfg.loop_buffer_off = 1'b1;
    add_loop(16, 1, KIND_PLAIN, 20, -1);
    add_straight(1);
    run_program(6000);
    expect_locked(loop_serial, 1'b0, "loop buffer off");
    cfg.loop_buffer_off = 1'b0;
  endtask

  // Fusion turned off for the body's pair, or whole, during a replay and
  // while the loop is detected with fused iterations still in the FTQ.
  // Entries allocated after the write hold the pair unfused.
  task automatic scenario_fuse_disable();
    $display("cycle %0d: %m", cycle);
    for (int round = 0; round < 16; round++) begin
      int id;
      int entries;
      entries = 1 + round % 3;
      add_straight(1);
      add_loop((entries == 1) ? 6 : 0, entries, KIND_FUSED, 120, -1);
      id = loop_serial;
      add_straight(2);
      fork
        begin
          if (round % 2 == 0) begin
            wait_active(4000);
            repeat ($urandom_range(0, 20)) @(negedge clk);
          end else begin
            for (int count = 0; (count < 4000) && (rename_loop != id); count++) begin
              @(negedge clk);
            end
            repeat ($urandom_range(0, 8)) @(negedge clk);
          end
          if (lb_active) begin
            fuse_writes_replay++;
          end else begin
            fuse_writes_before++;
          end
          // The write lands after a rising edge, so the entries allocated at
          // the next falling edge are the first ones after it
          @(posedge clk);
          #1;
          fuse_write_cycle = cycle;
          if (round % 4 < 2) begin
            cfg.fusion_off = 1'b1;
          end else begin
            cfg.fuse_pair_off[id%7] = 1'b1;
          end
        end
        run_program(12000);
      join
      run_program(12000);
      cfg.fusion_off    = 1'b0;
      cfg.fuse_pair_off = '0;
      expect_locked(id, 1'b1, "loop before a fusion disable");
    end
  endtask

  task automatic scenario_decode_redirects();
    $display("cycle %0d: %m", cycle);
    for (int round = 0; round < 4; round++) begin
      add_loop(20, 2, KIND_PLAIN, 40, -1);
      add_straight(2);
      fork
        begin
          repeat (30) begin
            @(negedge clk);
            decode_redirect = !lb_active && ($urandom_range(0, 19) == 0);
          end
          decode_redirect = 1'b0;
        end
        run_program(8000);
      join
      expect_locked(loop_serial, 1'b1, "loop after decode redirects");
    end
  endtask

  task automatic scenario_reset_in_replay();
    $display("cycle %0d: %m", cycle);
    for (int round = 0; round < 4; round++) begin
      add_loop(8 + round * 9, 1 + round % 2, KIND_PLAIN, 60, -1);
      add_straight(1);
      fork
        begin
          wait_active(4000);
          repeat ($urandom_range(0, 12)) @(negedge clk);
          resets_in_replay++;
          rst_n = 1'b0;
          @(negedge clk);
          restart_program();
          clear_inputs();
          @(negedge clk);
          rst_n = 1'b1;
          // Write in the first cycle after reset; it waits for ready
          add_straight(2);
        end
        run_program(8000);
      join_any
      disable fork;
      settle();
      run_program(8000);
    end
  endtask

  task automatic run_loop_block(int seed);
    program_mode    = 1'b1;
    cfg             = '0;
    path_rate       = RenameWidth;
    ready_percent_b = 100;
    must_lock       = 1'b1;
    strict_next     = 1'b0;
    restart_program();

    scenario_lock_sizes();
    path_rate = DeliverWidth;
    scenario_lock_sizes();
    path_rate = RenameWidth;
    scenario_never_locked();
    scenario_refused_fill();
    path_rate = RenameWidth;
    scenario_mid_body_exit();
    scenario_many_entries();
    scenario_carry_chains();

    // Rename backpressure and faster paths
    must_lock       = 1'b0;
    ready_percent_b = 60;
    path_rate       = DeliverWidth;
    scenario_mid_body_exit();
    scenario_flushes(24);
    must_lock       = 1'b1;
    ready_percent_b = 100;
    path_rate       = RenameWidth;
    scenario_flushes(72);
    scenario_disable();
    scenario_fuse_disable();
    scenario_decode_redirects();
    scenario_reset_in_replay();

    clear_inputs();
    program_mode = 1'b0;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors          = 0;
    cycle           = 0;
    written         = 0;
    delivered       = 0;
    flushed         = 0;
    latency_checked = 0;
    next_id         = 0;
    check_latency   = 1'b0;
    event_due       = 1'b0;
    flush_all       = 1'b0;
    rename_ready    = 1'b0;
    cfg             = '0;
    context_value   = '0;
    decode_redirect = 1'b0;
    path_idle       = 1'b1;
    program_mode    = 1'b0;
    lb_entry_valid  = '0;
    for (int index = 0; index < LoopStream; index++) begin
      lb_entry[index] = '0;
    end
    head_ptr            = '0;
    tail_ptr            = '0;
    loop_serial         = 0;
    locks               = 0;
    exits               = 0;
    replayed_uops       = 0;
    flushes_in_replay   = 0;
    resets_in_replay    = 0;
    backpressure_replay = 0;
    mid_body_exits      = 0;
    disable_exits       = 0;
    carry_moves         = 0;
    many_entries_locked = 0;
    long_chains_refused = 0;
    rename_loop         = -1;
    fuse_write_cycle    = -100;
    fuse_writes_replay  = 0;
    fuse_writes_before  = 0;
    path_full           = 1'b0;
    fill_loop           = -1;
    fill_slots          = 0;
    refused_fills       = 0;
    model_locked        = 1'b0;
    model_exit_known    = 1'b0;
    group_pending       = 1'b0;
    clear_inputs();
    randomize_ftq();

    // The queue alone, loop buffer off
    cfg.loop_buffer_off = 1'b1;

    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < Phases; phase++) begin
      run_phase(phase);
    end

    // Drain
    clear_inputs();
    rename_ready = 1'b1;
    repeat (UqDepth) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d uops never delivered", expected.size()));
    end
    if ((delivered < 10000) || (latency_checked < 100)) begin
      fail($sformatf(
           "too little traffic: %0d delivered, %0d latency checks", delivered, latency_checked));
    end

    // Loop programs, loop buffer on
    run_loop_block(seed);
    $display("loop buffer: %0d locks, %0d exits, %0d replayed uops, %0d flushes and %0d resets in replay, %0d backpressure cycles, %0d exits moved before a carry-out, %0d mid-body and %0d disable exits",
             locks, exits, replayed_uops, flushes_in_replay, resets_in_replay,
             backpressure_replay, carry_moves, mid_body_exits, disable_exits);
    $display("largest locked body: %0d entries", many_entries_locked);
    $display("fusion disabled: %0d writes in a replay, %0d before the lock", fuse_writes_replay,
             fuse_writes_before);
    if ((locks < 20) || (exits < 10) || (flushes_in_replay < 20) || (resets_in_replay < 2) ||
        (many_entries_locked != 2 * LoopMaxUops) ||
        (backpressure_replay == 0) || (carry_moves == 0) || (mid_body_exits == 0) ||
        (disable_exits == 0) || (long_chains_refused == 0) || (fuse_writes_replay == 0) ||
        (refused_fills == 0) ||
        (fuse_writes_before == 0)) begin
      fail("a loop-buffer case was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d written, %0d delivered, %0d flushed, %0d latency checks)",
               written, delivered, flushed, latency_checked);
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule


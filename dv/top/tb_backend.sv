// ============================================================================
// tb_backend.sv
// Rename and back-end model driven by the program trace
// ============================================================================

module tb_backend
  import flu_pkg::*;
  import tb_pkg::*;
  import flu_ref_model_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic [RenameWidth-1:0] rename_valid_i,
  input  rename_uop_t            rename_uop_i [RenameWidth],
  output logic                   rename_ready_o,

  output logic                   resolve_valid_o,
  input  logic                   resolve_ready_i,
  output resolve_t               resolve_o,

  output logic                   retire_valid_o,
  input  logic                   retire_ready_i,
  output ftq_ptr_t               retire_ftq_o,

  output logic                   redirect_valid_o,
  input  logic                   redirect_ready_i,
  output redirect_t              redirect_o
);

  // --------------------------------------------------------------------------
  // Outgoing transfers
  // --------------------------------------------------------------------------

  class tb_resolve_item;
    resolve_t        payload;
    longint unsigned not_before;
    bit              mispredict;
    bit              slow;
    bit              wrong_path;
    bit              behind;
  endclass

  class tb_retire_item;
    ftq_ptr_t        ftq;
    longint unsigned not_before;
  endclass

  tb_resolve_item  resolve_queue[$];
  tb_retire_item   retire_queue[$];
  redirect_t       redirect_queue[$];

  // --------------------------------------------------------------------------
  // Program position and statistics
  // --------------------------------------------------------------------------

  flu_ref_model    model;
  bit              enabled;
  longint unsigned cycle;
  longint unsigned reset_release_cycle;
  longint unsigned reset_first_offer_cycle;
  bit              in_reset;
  int unsigned     next_index;
  bit              started;
  bit              done;
  bit              discarding;
  longint unsigned discard_end_cycle;
  bit              waiting_first_uop;
  longint unsigned redirect_first_valid;
  longint unsigned redirect_target;

  rename_uop_t     current_uops[$];
  rename_uop_t     pending_sync;
  bit              hold_expected;
  bit              retire_blocked;
  int unsigned     retire_span;
  logic [RenameWidth-1:0] held_valid;
  rename_uop_t     held_first;
  bit              sync_pending;
  int              model_sp_delta;
  bit              entry_valid;
  ftq_ptr_t        entry_ftq;
  bit              oldest_valid;
  ftq_ptr_t        oldest_ftq;
  satp_t           current_satp;
  int unsigned     port_priv;
  vstate_t         model_vstate;
  logic [63:0]     vtype_csr;
  sp_delta_t       retired_sp_delta;

  int unsigned     error_count;
  longint unsigned instructions;
  longint unsigned uops_delivered;
  longint unsigned uops_wrong_path;
  longint unsigned sync_uops;
  longint unsigned fused_pairs;
  longint unsigned rename_slots_filled;
  longint unsigned resolutions_sent;
  longint unsigned redirects_sent;
  longint unsigned retires_sent;
  longint unsigned vtype_returns_sent;
  int unsigned     latency[$];
  longint unsigned latency_target[$];
  longint unsigned latency_instructions[$];
  longint unsigned latency_cycle[$];
  longint unsigned empty_slots;
  // Port counts of the last cycle, and of the cycles whose registered
  // events a reset cleared before they were seen
  longint unsigned cycle_uops;
  longint unsigned cycle_empty_slots;
  longint unsigned reset_uops;
  longint unsigned reset_empty_slots;
  longint unsigned first_uop_cycle;
  longint unsigned last_uop_cycle;

  // Test controls. Redirects of the kinds in hold_kinds wait for a
  // release, stores into the deferred range wait for apply_deferred_stores,
  // refetch_after_pc sends a refetch after the instruction at each PC, and
  // refetch_at_pc restarts the first refetch_at_limit instructions at each
  // PC once with RDR_REFETCH, or with refetch_kind when a test sets it.
  bit              hold_kinds [8];
  int unsigned     redirect_releases;
  longint unsigned defer_low;
  longint unsigned defer_high;
  tb_record        deferred_stores[$];
  int unsigned     deferred_taken;
  longint unsigned refetch_after_pc[$];
  longint unsigned refetch_at_pc[$];
  int unsigned     refetch_at_limit;
  redirect_kind_e  refetch_kind = RDR_REFETCH;
  int unsigned     refetches_injected;
  bit              injected_index [int unsigned];
  // trap_at_pc takes RDR_TRAP to trap_handler_pc at the first trap_at_limit
  // instructions at each PC, as an interrupt would. The handler is straight
  // code up to its xret, read from memory into the trace ahead of the
  // trapped instruction, which the xret then restarts.
  longint unsigned trap_at_pc[$];
  int unsigned     trap_at_limit;
  longint unsigned trap_handler_pc;
  int unsigned     traps_injected;
  // Restarts of an unretired instruction taken with older entries to retire,
  // and those of them at a straddling instruction (offset -1)
  int unsigned     restarts_retiring;
  int unsigned     restarts_straddling;
  longint unsigned handler_records;
  // A trap at a PC of trap_return_pc goes straight to the address that its
  // handler returns to, as though the vector were there, and the handler's
  // records up to its xret leave the trace
  longint unsigned trap_return_pc[$];
  int unsigned     traps_returned;
  bit              trapped_index [int unsigned];
  longint unsigned fused_kinds [8];
  longint unsigned sp_delta_checks;

  // With restart_armed set, the next delivery of restart_pc is restarted
  // once at that instruction: by RDR_TRAP to its own PC, as an interrupt
  // whose handler returns at once, or with restart_fused by
  // RDR_FUSE_SUPPRESS when it comes as the first of a fused pair, as after a
  // fault on the fused uop
  bit              restart_armed;
  bit              restart_fused;
  longint unsigned restart_pc;
  int unsigned     restarts_taken;

  // Mispredicts sent, by instruction, and whether the uop's vtype was unknown
  longint unsigned resolution_pc[$];
  cf_type_e        resolution_cf[$];
  bit              resolution_unknown[$];

  // With accept_fetch_faults set, a fetch fault uop where the log holds an
  // instruction is taken as a fault forced in the walker. It is checked and
  // the instruction restarted with RDR_REFETCH, as after a handler that
  // fixed the page.
  bit              accept_fetch_faults;
  int unsigned     forced_page_faults;
  int unsigned     forced_access_faults;

  // With tracker_disable_pending set, the next sync uop is the one that a
  // disabled stack tracker emits for its delta. The model follows the
  // tracker off from that uop on.
  bit              tracker_disable_pending;
  int unsigned     disable_syncs;

  // Instruction counts at each delivery of a marked PC, for rate windows
  longint unsigned mark_pc[$];
  longint unsigned mark_hit_pc[$];
  longint unsigned mark_cycle[$];
  longint unsigned mark_count[$];
  longint unsigned mark_slots[$];
  bit              mark_pred_taken[$];
  bit              mark_unknown[$];

  // Privilege faults checked, by privilege and rule, and ROM sequences of
  // SYSTEM encodings checked, by privilege
  longint unsigned priv_faults [4][PrivRules];
  longint unsigned priv_rom [4];

  // With returns_any_order set, a vtype return that is not yet due lets
  // later due resolutions pass it, as an out-of-order back end does. The
  // return of a vsetvl at a PC in slow_vtype_pc is delayed by a further
  // slow_vtype_base to slow_vtype_base + slow_vtype_span cycles, swept by
  // slow_vtype_step over the occurrences.
  bit              returns_any_order;
  int              resolve_driven;
  longint unsigned slow_vtype_pc[$];
  int unsigned     slow_vtype_base;
  int unsigned     slow_vtype_span;
  int unsigned     slow_vtype_step;
  int unsigned     slow_vtype_count;
  longint unsigned slow_vtype_sent[$];

  // With check_tag_life set, a vsetvl must not take a tag that a uop taken
  // at rename carries unknown while that uop's entry has not retired
  bit              check_tag_life;
  vset_tag_t       live_tag[$];
  ftq_ptr_t        live_tag_ftq[$];
  longint unsigned live_tag_pc[$];
  bit              live_tag_cf[$];
  int unsigned     tag_life_checks;

  // With fault_trap_delay set, the trap of a fault uop is sent that many
  // cycles after the uop, or a number drawn up to fault_trap_delay_max when
  // that is larger, and every uop that reaches rename before the next
  // back-end redirect transfers is counted as delivered after the fault
  int unsigned     fault_trap_delay;
  int unsigned     fault_trap_delay_max = 0;
  longint unsigned redirect_not_before;
  bit              fault_stop;
  longint unsigned fault_stop_pc;
  int unsigned     fault_stops;
  int unsigned     uops_after_fault;
  int unsigned     faults_followed;
  // Fault uops by PC, and the first uop behind each fault that was followed
  ftq_ptr_t        fault_stop_ftq;
  longint unsigned fault_stop_cycle;
  int unsigned     fault_pc_stops    [longint unsigned];
  int unsigned     fault_pc_followed [longint unsigned];
  longint unsigned followed_cycle[$];
  longint unsigned followed_fault_cycle[$];
  longint unsigned followed_fault_pc[$];
  ftq_ptr_t        followed_fault_ftq[$];
  longint unsigned followed_pc[$];
  ftq_ptr_t        followed_ftq[$];

  // With check_wrong_path_faults set, a fault uop on the wrong path stops
  // delivery in the same way until the next redirect or mispredict transfers.
  // A uop taken in the cycle of that transfer is of the flushed path.
  bit              check_wrong_path_faults;
  int unsigned     wrong_path_fault_stops;

  // With hold_resolutions set, no resolution is offered
  bit              hold_resolutions;

  // With check_kept_return set, a restart that echoes an unknown tag whose
  // return has transferred must deliver no uop that carries that tag unknown
  bit              check_kept_return;
  bit              kept_return [1 << VsetTagWidth];
  bit              kept_restart;
  vset_tag_t       kept_restart_tag;
  int unsigned     kept_restarts;
  int unsigned     kept_checks;
  int unsigned     kept_unknown_uops;

  // Kind of each measured restart, 1 for a trap-and-redirect
  bit              restart_trap;
  bit              latency_trap[$];

  // With check_ftq_order set, the FTQ entry of each instruction between two
  // back-end redirects is the entry of the one before it, or the next entry,
  // or the one after that when the instruction straddles out of an entry
  // that holds only its first half. No instruction keeps the entry of one
  // that carried entry_end.
  bit              check_ftq_order = 0;
  bit              ftq_order_valid = 0;
  ftq_ptr_t        ftq_order_last;
  bit              ftq_order_end;
  longint unsigned ftq_order_checks = 0;

  function automatic void check_entry_order(rename_uop_t first, rename_uop_t last);
    logic [FtqIdxWidth:0] step;
    step = {first.ftq.wrap, first.ftq.idx} - {ftq_order_last.wrap, ftq_order_last.idx};
    if (ftq_order_valid) begin
      ftq_order_checks++;
      if (step > 2 || (step == 0 && ftq_order_end) || (step == 2 && first.uop.offset != offset_t'(-1))) begin
        fail($sformatf("pc %h: FTQ entry %0d:%0d after entry %0d:%0d%s", first.pc, first.ftq.wrap, first.ftq.idx,
                       ftq_order_last.wrap, ftq_order_last.idx, ftq_order_end ? " whose entry end was delivered" : ""));
      end
    end
    ftq_order_valid = 1;
    ftq_order_last  = last.ftq;
    ftq_order_end   = last.entry_end;
  endfunction

  // With wrong_path_percent set, a mispredict still queued can be passed by
  // a resolution of a conditional branch on its wrong path, to the branch's
  // fall-through, as an out-of-order back end resolves it. The late
  // mispredict then restarts fetch again from its own uop.
  int unsigned     wrong_path_percent = 0;
  int unsigned     wrong_path_sent    = 0;

  function automatic void wrong_path_resolve(rename_uop_t r);
    tb_resolve_item item;
    int             pending;
    pending = -1;
    foreach (resolve_queue[i]) if (resolve_queue[i].mispredict && !resolve_queue[i].wrong_path) pending = i;
    if (pending < 0 || resolve_queue[pending].behind || redirect_queue.size() > 0) return;
    if (resolve_valid_o && resolve_driven >= pending) return;
    if (r.uop.cf != CF_BRANCH || !r.uop.last || r.uop.fuse != FUSE_NONE) return;
    if (!config_h.chance(StreamTest, wrong_path_percent)) return;
    item                  = new();
    item.payload          = '0;
    item.payload.kind     = RES_MISPREDICT;
    item.payload.ftq      = r.ftq;
    item.payload.offset   = r.uop.offset;
    item.payload.len32    = r.uop.len32;
    item.payload.cf       = r.uop.cf;
    item.payload.taken    = 1'b0;
    item.payload.target   = r.pc + (r.uop.len32 ? 4 : 2);
    item.payload.vstate   = r.vstate;
    item.payload.sp_delta = r.sp_delta;
    item.mispredict       = 1;
    item.wrong_path       = 1;
    item.not_before       = cycle + config_h.pick(StreamResolve, config_h.resolve_delay_min,
                                                  config_h.resolve_delay_max);
    resolve_queue[pending].behind = 1;
    resolve_queue.insert(pending, item);
    wrong_path_sent++;
  endfunction

  // Rename ready held low by the test, whatever the random share
  bit              ready_hold;

  // With flush_percent set, that share of correctly predicted branches is
  // resolved as a mispredict to its own next PC, which costs only a flush
  int unsigned     flush_percent = 0;
  int unsigned     flushes_sent  = 0;

  // Single-step of the trap-and-redirects sent. With single_step_percent 0
  // it stays clear, with 100 every redirect sets it, and between them each
  // redirect draws it from its own stream. With step_cold_clear set, the
  // first redirect after a reset keeps it clear, so that the run starts on
  // an empty uop cache with lookups on. step_in_force follows the last
  // redirect that transferred, as the block takes it.
  int unsigned     single_step_percent = 0;
  bit              step_cold_clear     = 0;
  bit              step_first_due;
  bit              step_in_force;
  int unsigned     stepped_redirects   = 0;
  int unsigned     stepped_fused       = 0;

  function automatic bit draw_single_step();
    if (single_step_percent == 0 || (step_cold_clear && step_first_due)) return 0;
    if (single_step_percent >= 100) return 1;
    return config_h.chance(StreamStep, single_step_percent);
  endfunction

  // With pair_vtype_trap set, an RDR_TRAP waits for a due vtype return and
  // both are offered in one cycle
  bit              pair_vtype_trap;
  int unsigned     vtype_trap_pairs;

  // Order of the uops at rename, on either path. The uops of an
  // instruction come back to back with crack_idx 0, 1 and so on, modulo 32,
  // the same pc, ftq and crack_cnt, and last on the final one only. A sync
  // uop stands between two instructions and is followed at once by the
  // first uop of the instruction at its pc. A back-end redirect starts the
  // order afresh, because it withdraws the rest of the old path.
  bit              order_open;
  rename_uop_t     order_first;
  int unsigned     order_count;
  bit              order_sync;
  rename_uop_t     order_sync_uop;
  longint unsigned order_checks = 0;
  bit              flushed;
  int unsigned     order_errors = 0;
  int unsigned     order_messages = 20;

  // Instructions of more than one uop that name sp, with and without the
  // sync uop ahead of them, split into ROM sequences and vector cracks
  longint unsigned sp_rom_synced  = 0;
  longint unsigned sp_rom_plain   = 0;
  longint unsigned sp_vec_synced  = 0;
  longint unsigned sp_vec_plain   = 0;

  function automatic bit is_sync(rename_uop_t r);
    return r.uop.cls == CLS_ALU && r.uop.op == OP_SP_SYNC;
  endfunction

  function automatic void order_fail(string message);
    order_errors++;
    if (order_errors <= order_messages) fail(message);
    else error_count++;
  endfunction

  function automatic void order_restart();
    order_open  = 0;
    order_count = 0;
    order_sync  = 0;
  endfunction

  function automatic void check_order(rename_uop_t r);
    int unsigned index;
    order_checks++;

    // Sync uop, between instructions only
    if (is_sync(r)) begin
      if (r.uop.crack_idx != 0 || r.uop.crack_cnt != 1 || !r.uop.last || r.sp_delta != '0 || r.entry_end ||
          r.pred_taken) begin
        order_fail($sformatf("sync uop at pc %h: crack %0d/%0d last %0d sp_delta %0d entry_end %0d pred_taken %0d, expected 0/1, 1, 0, 0, 0",
                             r.pc, r.uop.crack_idx, r.uop.crack_cnt, r.uop.last, $signed(r.sp_delta), r.entry_end,
                             r.pred_taken));
      end
      if (order_open) begin
        order_fail($sformatf("sync uop (imm %0d) at pc %h between uop %0d and uop %0d of the instruction at pc %h (crack_cnt %0d)",
                             $signed(r.uop.imm), r.pc, order_count - 1, order_count, order_first.pc,
                             order_first.uop.crack_cnt));
        return;
      end
      if (order_sync) begin
        order_fail($sformatf("sync uop at pc %h follows the sync uop at pc %h", r.pc, order_sync_uop.pc));
      end
      order_sync     = 1;
      order_sync_uop = r;
      return;
    end

    // First uop behind a sync
    if (order_sync) begin
      if (r.pc != order_sync_uop.pc || r.ftq != order_sync_uop.ftq || r.uop.offset != order_sync_uop.uop.offset ||
          r.uop.crack_idx != 0) begin
        order_fail($sformatf("sync uop at pc %h ftq %0d offset %0d is followed by uop %0d at pc %h ftq %0d offset %0d",
                             order_sync_uop.pc, order_sync_uop.ftq, $signed(order_sync_uop.uop.offset),
                             r.uop.crack_idx, r.pc, r.ftq, $signed(r.uop.offset)));
      end
      order_sync = 0;
    end

    // Uops of one instruction
    index = order_count % 32;
    if (order_open) begin
      if (r.pc != order_first.pc || r.ftq != order_first.ftq || r.uop.crack_cnt != order_first.uop.crack_cnt ||
          r.uop.crack_idx != index) begin
        order_fail($sformatf("uop at pc %h crack %0d/%0d inside the instruction at pc %h, expected its uop %0d of %0d",
                             r.pc, r.uop.crack_idx, r.uop.crack_cnt, order_first.pc, index,
                             order_first.uop.crack_cnt));
        order_first = r;
        order_count = r.uop.crack_idx;
      end
    end else begin
      if (r.uop.crack_idx != 0) begin
        order_fail($sformatf("uop at pc %h crack %0d/%0d starts an instruction", r.pc, r.uop.crack_idx,
                             r.uop.crack_cnt));
      end
      order_first = r;
      order_count = r.uop.crack_idx;
    end
    order_count++;
    // crack_cnt 0 stands for 32 uops or more
    if (r.uop.crack_cnt != 0 ? r.uop.last != (order_count == r.uop.crack_cnt) : (r.uop.last && order_count < 32)) begin
      order_fail($sformatf("uop at pc %h crack %0d/%0d has last %0d", r.pc, r.uop.crack_idx, r.uop.crack_cnt,
                           r.uop.last));
    end
    order_open = !r.uop.last;
    if (r.uop.last) order_count = 0;
  endfunction

  function automatic void reset_state();
    resolve_queue.delete();
    retire_queue.delete();
    retire_span = 0;
    resolve_driven = 0;
    live_tag.delete();
    live_tag_ftq.delete();
    live_tag_pc.delete();
    live_tag_cf.delete();
    redirect_queue.delete();
    current_uops.delete();
    order_restart();
    sync_pending      = 0;
    hold_expected     = 0;
    model_sp_delta    = 0;
    discarding        = 1;
    discard_end_cycle = '1;
    waiting_first_uop = 0;
    entry_valid       = 0;
    oldest_valid      = 0;
    started           = 0;
    next_index        = 0;
    model_vstate      = '0;
    vtype_csr         = '0;
    retired_sp_delta  = '0;
    current_satp      = '0;
    port_priv         = 3;
    step_first_due    = 1;
    step_in_force     = 0;
  endfunction

  initial begin
    model               = new();
    enabled             = 0;
    in_reset            = 1;
    reset_release_cycle = 0;
    reset_first_offer_cycle = 0;
    cycle               = 0;
    done                = 0;
    error_count         = 0;
    instructions        = 0;
    uops_delivered      = 0;
    uops_wrong_path     = 0;
    sync_uops           = 0;
    fused_pairs         = 0;
    rename_slots_filled = 0;
    resolutions_sent    = 0;
    redirects_sent      = 0;
    retires_sent        = 0;
    vtype_returns_sent  = 0;
    first_uop_cycle     = 0;
    last_uop_cycle      = 0;
    empty_slots         = 0;
    cycle_uops          = 0;
    cycle_empty_slots   = 0;
    reset_uops          = 0;
    reset_empty_slots   = 0;
    redirect_releases   = 0;
    defer_low           = 0;
    defer_high          = 0;
    deferred_taken      = 0;
    refetch_at_limit    = 0;
    refetches_injected  = 0;
    trap_at_limit       = 0;
    trap_handler_pc     = 0;
    traps_injected      = 0;
    traps_returned      = 0;
    restarts_retiring   = 0;
    restarts_straddling = 0;
    handler_records     = 0;
    sp_delta_checks     = 0;
    ready_hold          = 0;
    pair_vtype_trap     = 0;
    vtype_trap_pairs    = 0;
    accept_fetch_faults = 0;
    tracker_disable_pending = 0;
    disable_syncs       = 0;
    forced_page_faults  = 0;
    forced_access_faults = 0;
    retire_span         = 0;
    returns_any_order   = 0;
    slow_vtype_base     = 0;
    slow_vtype_span     = 0;
    slow_vtype_step     = 0;
    slow_vtype_count    = 0;
    check_tag_life      = 0;
    tag_life_checks     = 0;
    fault_trap_delay    = 0;
    redirect_not_before = 0;
    fault_stop          = 0;
    fault_stop_pc       = 0;
    fault_stops         = 0;
    uops_after_fault    = 0;
    faults_followed     = 0;
    check_wrong_path_faults = 0;
    wrong_path_fault_stops  = 0;
    hold_resolutions    = 0;
    check_kept_return   = 0;
    kept_restart        = 0;
    kept_restart_tag    = '0;
    kept_restarts       = 0;
    kept_checks         = 0;
    kept_unknown_uops   = 0;
    restart_trap        = 0;
    restart_armed       = 0;
    restart_fused       = 0;
    restart_pc          = 0;
    restarts_taken      = 0;
    foreach (kept_return[i]) kept_return[i] = 0;
    if ($value$plusargs("order_messages=%d", order_messages)) $display("backend: up to %0d order messages", order_messages);
    foreach (hold_kinds[i]) hold_kinds[i] = 0;
    foreach (fused_kinds[i]) fused_kinds[i] = 0;
    foreach (priv_faults[i, j]) priv_faults[i][j] = 0;
    foreach (priv_rom[i]) priv_rom[i] = 0;
    reset_state();
  end

  function automatic void apply_deferred_stores();
    while (deferred_stores.size() > 0) begin
      tb_record store;
      store = deferred_stores.pop_front();
      memory_h.write(store.store_address, store.store_data, store.store_size);
    end
  endfunction

  function automatic bit redirect_held();
    return redirect_queue.size() > 0 && hold_kinds[redirect_queue[0].kind] && redirect_releases == 0;
  endfunction

  function automatic logic [15:0] parcel(longint unsigned pc);
    logic [63:0] word;
    word = memory_h.read64(pc);
    return word[int'(8 * (pc & 6))+:16];
  endfunction

  // Records of the handler's instructions, from trap_handler_pc to the
  // first xret, inserted at a trace index. Returns their number.
  function automatic int unsigned insert_handler(int unsigned at, int unsigned priv);
    longint unsigned pc;
    int unsigned     count;
    tb_record        record;
    pc    = trap_handler_pc;
    count = 0;
    do begin
      record          = new();
      record.trap     = 0;
      record.pc       = pc;
      record.encoding = {16'h0, parcel(pc)};
      if (record.encoding[1:0] == 2'b11) record.encoding[31:16] = parcel(pc + 2);
      record.priv     = priv;
      record.flags    = 0;
      trace_h.records.insert(at + count, record);
      count++;
      pc += record.length();
    end while (!is_xret(record.encoding) && count < 64);
    if (!is_xret(record.encoding)) fail($sformatf("no xret in 64 instructions of the handler at %h", trap_handler_pc));
    handler_records += count;
    return count;
  endfunction

  // Drops the handler's records at next_index up to and including its xret
  function automatic bit drop_handler();
    int unsigned count;
    count = 0;
    while (next_index + 1 < trace_h.records.size() && count < 64) begin
      tb_record record;
      record = trace_h.records[next_index];
      if (record.trap || record.flags != 0) break;
      trace_h.records.delete(next_index);
      count++;
      if (is_xret(record.encoding)) return 1;
    end
    fail($sformatf("no xret in the %0d plain records of the handler at %h", count, record_pc()));
    return 0;
  endfunction

  // Runs the program again from its start, after a reset of the block
  function automatic void restart();
    reset_state();
    done = 0;
    latency.delete();
    latency_target.delete();
    latency_instructions.delete();
    latency_cycle.delete();
    latency_trap.delete();
  endfunction

  function automatic void fail(string message);
    error_count++;
    $error("backend: cycle %0d: %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Instruction classes seen in the trace
  // --------------------------------------------------------------------------

  function automatic bit is_xret(logic [31:0] encoding);
    return encoding == 32'h3020_0073 || encoding == 32'h1020_0073;
  endfunction

  function automatic bit is_fence_i(logic [31:0] encoding);
    return encoding[6:0] == 7'h0F && encoding[14:12] == 3'b001;
  endfunction

  function automatic bit is_sfence_vma(logic [31:0] encoding);
    return encoding[6:0] == 7'h73 && encoding[14:12] == 3'b000 && encoding[31:25] == 7'b0001001;
  endfunction

  function automatic bit is_vset(logic [31:0] encoding);
    return encoding[6:0] == 7'h57 && encoding[14:12] == 3'b111;
  endfunction

  function automatic bit is_vsetvl(logic [31:0] encoding);
    return encoding[6:0] == 7'h57 && encoding[14:12] == 3'b111 && encoding[31:25] == 7'b1000000;
  endfunction

  // A fetch fault is delivered with bits [47:0] of its PC extended, by sign
  // under translation and by zero in Bare and M mode, which is not the PC
  // of a fault at an address outside that range
  function automatic longint unsigned delivered_pc(tb_record record);
    if (!record.trap || !(record.cause == 1 || record.cause == 12)) return record.pc;
    if (record.priv != 3 && current_satp.mode != SATP_BARE) return {{16{record.pc[47]}}, record.pc[47:0]};
    return {16'h0, record.pc[47:0]};
  endfunction

  // --------------------------------------------------------------------------
  // Outgoing requests
  // --------------------------------------------------------------------------

  function automatic void start_discard();
    discarding = 1;
    ftq_order_valid = 0;
    discard_end_cycle = '1;
  endfunction

  function automatic void send_redirect(redirect_kind_e kind, longint unsigned target,
                                        rename_uop_t at, bit at_valid, int unsigned priv,
                                        tb_record record);
    redirect_t redirect;
    redirect                   = '0;
    redirect.kind              = kind;
    redirect.target            = target;
    redirect.ftq_valid         = at_valid;
    redirect.ftq               = at.ftq;
    redirect.offset            = at.uop.offset;
    redirect.priv              = priv_e'(priv[1:0]);
    port_priv                  = priv;
    redirect.satp              = current_satp;
    redirect.single_step       = draw_single_step();
    step_first_due             = 0;
    redirect.vstate            = '0;
    redirect.vstate.vtype      = model_vstate.vtype;
    redirect.sp_delta          = retired_sp_delta;
    model_vstate.unknown       = 1'b0;
    model_sp_delta             = int'($signed(retired_sp_delta));
    sync_pending               = 0;
    if (kind == RDR_SFENCE_VMA && record != null) begin
      redirect.sfence_addr_valid = record.encoding[19:15] != 5'd0;
      redirect.sfence_addr       = record.rs1_value;
      redirect.sfence_asid_valid = record.encoding[24:20] != 5'd0;
      redirect.sfence_asid       = record.rs2_value[AsidWidth-1:0];
    end
    if (at_valid) retire_before(at.ftq, at.uop.offset, !(kind inside {RDR_TRAP, RDR_FUSE_SUPPRESS, RDR_REFETCH}));
    live_tag.delete();
    live_tag_ftq.delete();
    live_tag_pc.delete();
    live_tag_cf.delete();
    redirect_queue.push_back(redirect);
    redirect_target = target;
    entry_valid  = 0;
    oldest_valid = 0;
    start_discard();
  endfunction

  function automatic void send_mispredict(rename_uop_t at, longint unsigned fall_through,
                                          longint unsigned target);
    tb_resolve_item item;
    item                    = new();
    item.payload            = '0;
    item.payload.kind       = RES_MISPREDICT;
    item.payload.ftq        = at.ftq;
    item.payload.offset     = (at.uop.fuse != FUSE_NONE) ? at.uop.offset2 : at.uop.offset;
    item.payload.len32      = (at.uop.fuse != FUSE_NONE) ? at.uop.len32_2 : at.uop.len32;
    item.payload.cf         = at.uop.cf;
    item.payload.taken      = target != fall_through;
    item.payload.target     = target;
    item.payload.vstate     = at.vstate;
    item.payload.sp_delta   = at.sp_delta;
    model_sp_delta          = int'($signed(at.sp_delta));
    item.mispredict         = 1;
    resolution_pc.push_back(at.pc);
    resolution_cf.push_back(at.uop.cf);
    resolution_unknown.push_back(at.vstate.unknown);
    item.not_before         = cycle + config_h.pick(StreamResolve, config_h.resolve_delay_min, config_h.resolve_delay_max);
    resolve_queue.push_back(item);
    redirect_target = target;
    start_discard();
  endfunction

  function automatic void send_vtype_return(rename_uop_t at, logic [63:0] vtype_value);
    tb_resolve_item item;
    item                      = new();
    item.payload              = '0;
    item.payload.kind         = RES_VTYPE;
    item.payload.ftq          = at.ftq;
    item.payload.offset       = at.uop.offset;
    item.payload.vstate.tag   = at.vstate.tag;
    item.payload.vstate.vtype = model.vtype_from_csr(vtype_value);
    item.mispredict           = 0;
    item.not_before           = cycle + config_h.pick(StreamVtype, config_h.vtype_delay_min, config_h.vtype_delay_max);
    foreach (slow_vtype_pc[i]) begin
      if (slow_vtype_pc[i] == at.pc) begin
        item.slow        = 1;
        item.not_before += slow_vtype_base + (slow_vtype_span == 0 ? 0 :
                                              (slow_vtype_count * slow_vtype_step) % (slow_vtype_span + 1));
        slow_vtype_count++;
      end
    end
    resolve_queue.push_back(item);
  endfunction

  // Tags carried unknown by uops taken at rename, by entry. A trap-and-
  // redirect comes after every older entry has retired, and a retire
  // transfer retires its entry and every older one. Once the tag's return
  // has transferred, only control transfers hold it.
  function automatic void track_tags(tb_record record, rename_uop_t uops[$]);
    foreach (uops[i]) begin
      if (uops[i].uop.cls == CLS_VSET && uops[i].vstate.unknown) begin
        tag_life_checks++;
        foreach (live_tag[k]) begin
          if (live_tag[k] == uops[i].vstate.tag) begin
            fail($sformatf("pc %h: vsetvl in entry %0d:%0d takes tag %0d, which the uop at pc %h of unretired entry %0d:%0d carries unknown",
                           record.pc, uops[i].ftq.wrap, uops[i].ftq.idx, uops[i].vstate.tag, live_tag_pc[k],
                           live_tag_ftq[k].wrap, live_tag_ftq[k].idx));
            break;
          end
        end
      end
      if (uops[i].vstate.unknown) begin
        bit known;
        known = 0;
        foreach (live_tag[k]) begin
          if (live_tag[k] == uops[i].vstate.tag && live_tag_ftq[k] == uops[i].ftq &&
              (live_tag_cf[k] || uops[i].uop.cf == CF_NONE)) begin
            known = 1;
          end
        end
        // A uop that is no control transfer holds no tag whose return has come
        if (uops[i].uop.cf == CF_NONE && kept_return[uops[i].vstate.tag]) known = 1;
        if (!known) begin
          live_tag.push_back(uops[i].vstate.tag);
          live_tag_ftq.push_back(uops[i].ftq);
          live_tag_pc.push_back(uops[i].pc);
          live_tag_cf.push_back(uops[i].uop.cf != CF_NONE);
        end
      end
    end
  endfunction

  function automatic void drop_live_tag(int k);
    live_tag.delete(k);
    live_tag_ftq.delete(k);
    live_tag_pc.delete(k);
    live_tag_cf.delete(k);
  endfunction

  function automatic void retire_tags(ftq_ptr_t ftq);
    for (int k = live_tag.size() - 1; k >= 0; k--) begin
      if (live_tag_ftq[k] == ftq || ftq_older(live_tag_ftq[k], ftq)) drop_live_tag(k);
    end
  endfunction

  function automatic void return_tag(vset_tag_t tag);
    for (int k = live_tag.size() - 1; k >= 0; k--) begin
      if (live_tag[k] == tag && !live_tag_cf[k]) drop_live_tag(k);
    end
  endfunction

  // oldest_ftq is the oldest live entry not yet queued to retire
  function automatic void push_retire(ftq_ptr_t ftq, int unsigned delay);
    tb_retire_item item;
    item            = new();
    item.ftq        = ftq;
    item.not_before = cycle + delay;
    retire_queue.push_back(item);
    oldest_valid = 1;
    oldest_ftq   = ftq_inc(ftq, (FtqIdxWidth + 1)'(1));
  endfunction

  // The first entry seen after a trap-and-redirect is the oldest live one,
  // because the redirect frees every entry. When its first instruction
  // straddles into it (offset -1), the entry before it holds the first half
  // and is the oldest.
  function automatic void entry_seen(ftq_ptr_t ftq, offset_t offset);
    if (!oldest_valid) begin
      oldest_valid = 1;
      oldest_ftq   = (offset == offset_t'(-1)) ? ftq_ptr_t'({ftq.wrap, ftq.idx} - 1'b1) : ftq;
    end
    if (entry_valid && ftq != entry_ftq) begin
      push_retire(entry_ftq, config_h.pick(StreamRetire, config_h.retire_delay_min, config_h.retire_delay_max));
    end
    entry_valid = 1;
    entry_ftq   = ftq;
  endfunction

  // Entries older than a redirecting instruction must retire first. Naming
  // the entry just older than it also retires entries that hold only the
  // first half of a straddling instruction and so carry no uop. The entry
  // with the first half of an unretired redirecting instruction (offset -1)
  // is left to the redirect, which frees it.
  function automatic void retire_before(ftq_ptr_t ftq, offset_t offset, bit at_retired);
    ftq_ptr_t last;
    last = ftq_ptr_t'({ftq.wrap, ftq.idx} - ((offset == offset_t'(-1) && !at_retired) ? 2'd2 : 2'd1));
    if (oldest_valid && !ftq_older(last, oldest_ftq)) begin
      push_retire(last, 0);
      if (!at_retired) restarts_retiring++;
      if (!at_retired && offset == offset_t'(-1)) restarts_straddling++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Instruction check
  // --------------------------------------------------------------------------

  function automatic void compare_instruction(tb_record record, rename_uop_t uops[$]);
    uop_t  expected[$];
    string difference;

    // Fetch faults. Only a fault on the second half of a straddling
    // instruction has its tval past the pc, and only that one is 32 bits.
    if (record.trap && (record.cause == 1 || record.cause == 12)) begin
      uop_t fault;
      fault = flu_ref_model::fetch_fault_uop(record.pc, record.tval != record.pc, record.cause == 12,
                                             record.tval != record.pc);
      expected.push_back(fault);
    end else begin
      uop_t sync;
      bit   sync_expected;
      model.priv = port_priv;
      model.expand(record.encoding, record.pc, model_vstate.vtype, expected);
      if (model.priv_checks_on) check_privilege(record, expected);
      sync_expected = model.track_sp(expected, model_sp_delta, sync);
      if (sync_expected != sync_pending) begin
        fail($sformatf("pc %h: sync uop %s, the stack tracker model %s one", record.pc,
                       sync_pending ? "delivered" : "missing", sync_expected ? "expects" : "expects no"));
      end else if (sync_expected && (pending_sync.uop.imm != sync.imm || pending_sync.uop.dst != sync.dst ||
                                     pending_sync.uop.src[0] != sync.src[0] || pending_sync.pc != record.pc)) begin
        fail($sformatf("pc %h: sync uop imm %h pc %h, expected imm %h", record.pc, pending_sync.uop.imm,
                       pending_sync.pc, sync.imm));
      end
    end
    sync_pending = 0;

    check_sp_delta(record, uops);

    if (expected.size() != uops.size()) begin
      fail($sformatf("pc %h encoding %h: %0d uops, reference model expects %0d",
                     record.pc, record.encoding, uops.size(), expected.size()));
      foreach (uops[i]) $display("backend:   delivered %0d: %s", i, flu_ref_model::describe(uops[i].uop));
      foreach (expected[i]) $display("backend:   expected  %0d: %s", i, flu_ref_model::describe(expected[i]));
      return;
    end
    foreach (uops[i]) begin
      difference = flu_ref_model::compare(expected[i], uops[i].uop);
      if (difference != "") fail($sformatf("pc %h encoding %h uop %0d: %s", record.pc, record.encoding, i, difference));
    end
  endfunction

  // The log's privilege must be the one of the last redirect, and a fault
  // of the model's privilege rules must be an illegal-instruction trap in
  // the log with the encoding in tval
  function automatic void check_privilege(tb_record record, uop_t expected[$]);
    if (record.priv != port_priv) begin
      fail($sformatf("pc %h: the log runs at privilege %0d, the last redirect gave %0d", record.pc, record.priv,
                     port_priv));
    end
    if (model.priv_rule >= 0) begin
      priv_faults[port_priv][model.priv_rule]++;
      if (!record.trap || record.cause != 2 || record.tval != record.encoding) begin
        fail($sformatf("pc %h encoding %h: privilege rule %0d at privilege %0d, but the log has no illegal-instruction trap with the encoding",
                       record.pc, record.encoding, model.priv_rule, port_priv));
      end
    end else if (expected.size() == 2 && expected[1].cls == CLS_SYSTEM) begin
      priv_rom[port_priv]++;
    end
  endfunction

  // Every uop carries the delta in force after it, which the stack
  // tracker model gives after the whole instruction
  function automatic void check_sp_delta(tb_record record, rename_uop_t uops[$]);
    if (!config_h.sp_tracker_on) return;
    foreach (uops[i]) begin
      sp_delta_checks++;
      if (int'($signed(uops[i].sp_delta)) != model_sp_delta) begin
        fail($sformatf("pc %h uop %0d: sp_delta %0d, the stack tracker model %0d", record.pc, i,
                       $signed(uops[i].sp_delta), model_sp_delta));
      end
    end
  endfunction

  // Stack tracking of a fused uop. The model rebases or syncs the pair
  // as one uop with the immediate of the fusion table.
  function automatic void track_fused(tb_record record, tb_record second, rename_uop_t fused);
    uop_t        candidate[$];
    uop_t        sync;
    bit          sync_expected;
    rename_uop_t single[$];
    candidate.push_back(fused.uop);
    if (fused.uop.fuse == FUSE_ADD_LD) begin
      candidate[0].imm = flu_ref_model::decode(second.encoding, second.pc).imm;
    end
    sync_expected = model.track_sp(candidate, model_sp_delta, sync);
    if (sync_expected != sync_pending) begin
      fail($sformatf("pc %h fused: sync uop %s, the stack tracker model %s one", record.pc,
                     sync_pending ? "delivered" : "missing", sync_expected ? "expects" : "expects no"));
    end else if (sync_expected && pending_sync.uop.imm != sync.imm) begin
      fail($sformatf("pc %h fused: sync uop imm %h, expected %h", record.pc, pending_sync.uop.imm, sync.imm));
    end
    sync_pending = 0;
    if (fused.uop.fuse == FUSE_ADD_LD && fused.uop.imm != candidate[0].imm) begin
      fail($sformatf("pc %h fused: indexed load imm %h, expected %h after rebasing", record.pc, fused.uop.imm,
                     candidate[0].imm));
    end
    single.push_back(fused);
    check_sp_delta(record, single);
  endfunction

  // Vtype state and stack delta carried by each uop of an instruction
  function automatic void check_state(tb_record record, rename_uop_t uops[$]);
    vstate_t previous;
    vstate_t after;
    previous = model_vstate;
    foreach (uops[i]) begin
      after = previous;
      if (uops[i].uop.cls == CLS_VSET) after = flu_ref_model::vset_state(uops[i].uop, previous);
      if (after.unknown) begin
        // Known again once the return arrives, with the returned value
        if (uops[i].uop.cls == CLS_VSET && !uops[i].vstate.unknown) begin
          fail($sformatf("pc %h: vsetvl uop with a known vstate %h", record.pc, uops[i].vstate));
        end else if (!uops[i].vstate.unknown && uops[i].vstate.vtype != after.vtype) begin
          fail($sformatf("pc %h uop %0d: vstate %h while the vtype awaits a return of %h",
                         record.pc, i, uops[i].vstate, after.vtype));
        end
      end else if (uops[i].vstate.unknown || uops[i].vstate.vtype != after.vtype) begin
        fail($sformatf("pc %h uop %0d: vstate %h, expected known vtype %h", record.pc, i,
                       uops[i].vstate, after.vtype));
      end
      if (!config_h.sp_tracker_on && uops[i].sp_delta != '0) begin
        fail($sformatf("pc %h uop %0d: sp_delta %0d with the stack tracker off", record.pc, i,
                       $signed(uops[i].sp_delta)));
      end
      if (uops[i].pred_taken && i != uops.size() - 1) begin
        fail($sformatf("pc %h uop %0d: pred_taken on a uop that is not the last", record.pc, i));
      end
      previous = after;
    end
  endfunction

  function automatic void count_sp_instruction();
    bit names_sp;
    names_sp = 0;
    if (current_uops.size() < 2) return;
    foreach (current_uops[i]) begin
      if (flu_ref_model::is_sp(current_uops[i].uop.dst)) names_sp = 1;
      foreach (current_uops[i].uop.src[k]) if (flu_ref_model::is_sp(current_uops[i].uop.src[k])) names_sp = 1;
    end
    if (!names_sp) return;
    if (current_uops[0].uop.cls == CLS_SYSTEM) begin
      if (sync_pending) sp_rom_synced++;
      else sp_rom_plain++;
    end else begin
      if (sync_pending) sp_vec_synced++;
      else sp_vec_plain++;
    end
  endfunction

  // Called with the uops of one instruction, or one fused uop
  function automatic void finish_instruction();
    tb_record        record;
    tb_record        second;
    tb_record        following;
    rename_uop_t     last;
    int unsigned     consumed;
    longint unsigned fall_through;
    longint unsigned next_pc;
    longint unsigned predicted;
    sp_delta_t       delta_before;

    last         = current_uops[$];
    record       = trace_h.records[next_index];
    consumed     = 1;
    delta_before = retired_sp_delta;

    // Restart of a chosen instruction, as a trap or refetch taken at it
    // would do. The delta echoed is the one retired before it.
    if (last.uop.fuse == FUSE_NONE && !record.trap && refetches_injected < refetch_at_limit &&
        !injected_index.exists(next_index)) begin
      foreach (refetch_at_pc[i]) begin
        if (refetch_at_pc[i] == record.pc) begin
          injected_index[next_index] = 1;
          refetches_injected++;
          sync_pending = 0;
          send_redirect(refetch_kind, record.pc, current_uops[0], 1, record.priv, record);
          current_uops.delete();
          return;
        end
      end
    end

    // Armed restart at its own PC
    if (restart_armed && record.pc == restart_pc && !record.trap &&
        (last.uop.fuse != FUSE_NONE) == restart_fused) begin
      restart_armed = 0;
      restarts_taken++;
      sync_pending = 0;
      send_redirect(restart_fused ? RDR_FUSE_SUPPRESS : RDR_TRAP, record.pc, restart_fused ? last : current_uops[0],
                    1, record.priv, record);
      current_uops.delete();
      return;
    end

    // Trap taken at a chosen instruction before it retires. The handler
    // starts with the delta and vtype retired before the instruction.
    if (last.uop.fuse == FUSE_NONE && !record.trap && traps_injected < trap_at_limit &&
        !trapped_index.exists(next_index)) begin
      foreach (trap_at_pc[i]) begin
        if (trap_at_pc[i] == record.pc) begin
          int unsigned count;
          count = insert_handler(next_index, 3);
          trapped_index[next_index+count] = 1;
          traps_injected++;
          sync_pending = 0;
          send_redirect(RDR_TRAP, trap_handler_pc, current_uops[0], 1, 3, record);
          current_uops.delete();
          return;
        end
      end
    end

    // Fused pair
    if (last.uop.fuse != FUSE_NONE) begin
      fused_pairs++;
      if (step_in_force) begin
        stepped_fused++;
        fail($sformatf("pc %h: fused uop while single_step is in force", record.pc));
      end
      if (current_uops.size() != 1) begin
        fail($sformatf("pc %h: fused uop is not alone in its instruction", record.pc));
      end
      if (next_index + 1 >= trace_h.records.size()) begin
        fail($sformatf("pc %h: fused uop at the end of the program", record.pc));
        return;
      end
      second = trace_h.records[next_index+1];

      // A fault in a fused pair is taken again with the pair unfused
      if (record.trap || second.trap) begin
        current_uops.delete();
        send_redirect(RDR_FUSE_SUPPRESS, record.pc, last, 1, record.priv, record);
        return;
      end
      if (second.pc != record.pc + record.length()) begin
        fail($sformatf("pc %h: fused uop does not match two consecutive instructions", record.pc));
      end else if (config_h.check_uops) begin
        string difference;
        difference = model.check_fused(record.encoding, second.encoding, record.pc, last.uop);
        if (difference != "") fail($sformatf("pc %h fused: %s", record.pc, difference));
        track_fused(record, second, last);
      end
      fused_kinds[last.uop.fuse]++;
      consumed = 2;
    end else begin
      count_sp_instruction();
      if (config_h.check_uops) compare_instruction(record, current_uops);
    end
    check_state(record, current_uops);
    if (check_tag_life) track_tags(record, current_uops);
    retired_sp_delta = last.sp_delta;

    entry_seen(last.ftq, current_uops[0].uop.offset);
    if (check_ftq_order) check_entry_order(current_uops[0], last);
    instructions += consumed;
    for (int i = 0; i < int'(consumed); i++) begin
      following = trace_h.records[next_index+i];
      if ((following.flags & TraceStore) != 0) begin
        if (following.store_address >= defer_low && following.store_address < defer_high) begin
          deferred_stores.push_back(following);
          deferred_taken++;
        end else begin
          memory_h.write(following.store_address, following.store_data, following.store_size);
        end
      end
      // The log shows vtype only when it changes
      if ((following.flags & TraceVtype) != 0) begin
        vtype_csr          = following.vtype;
        model_vstate.vtype = model.vtype_from_csr(following.vtype);
      end
      if ((following.flags & TraceVtype) != 0 || is_vset(following.encoding)) begin
        model_vstate.unknown = is_vsetvl(following.encoding);
      end
    end
    foreach (mark_pc[i]) begin
      if (mark_pc[i] == record.pc) begin
        mark_hit_pc.push_back(record.pc);
        mark_cycle.push_back(cycle);
        mark_count.push_back(instructions);
        mark_slots.push_back(rename_slots_filled);
        mark_pred_taken.push_back(last.pred_taken);
        mark_unknown.push_back(last.vstate.unknown);
      end
    end

    record = trace_h.records[next_index+consumed-1];
    next_index += consumed;
    current_uops.delete();
    if (next_index >= trace_h.records.size()) begin
      done = 1;
      return;
    end
    following = trace_h.records[next_index];
    next_pc   = following.pc;
    fall_through = record.pc + record.length();

    // Traps and serializing instructions. A trapped instruction did not
    // retire, so the echoed delta is the one before it.
    if (record.trap) begin
      retired_sp_delta = delta_before;
      foreach (trap_return_pc[i]) begin
        if (trap_return_pc[i] == record.pc && drop_handler()) begin
          following = trace_h.records[next_index];
          next_pc   = following.pc;
          traps_returned++;
        end
      end
      send_redirect(RDR_TRAP, next_pc, last, 1, following.priv, record);
      if (fault_trap_delay > 0 && last.uop.cls == CLS_FAULT) hold_fault_trap(last);
      return;
    end
    if ((record.flags & TraceSatp) != 0) begin
      current_satp = satp_t'(record.satp);
      send_redirect(RDR_CSR_REFETCH, next_pc, last, 1, following.priv, record);
      return;
    end
    if (is_xret(record.encoding)) begin
      send_redirect(RDR_XRET, next_pc, last, 1, following.priv, record);
      return;
    end
    if (is_fence_i(record.encoding)) begin
      send_redirect(RDR_FENCE_I, next_pc, last, 1, following.priv, record);
      return;
    end
    if (is_sfence_vma(record.encoding)) begin
      send_redirect(RDR_SFENCE_VMA, next_pc, last, 1, following.priv, record);
      return;
    end
    foreach (refetch_after_pc[i]) begin
      if (refetch_after_pc[i] == record.pc) begin
        send_redirect(RDR_CSR_REFETCH, next_pc, last, 1, following.priv, record);
        return;
      end
    end
    if (is_vsetvl(record.encoding)) send_vtype_return(last, vtype_csr);

    // Predicted path. Decode redirects guarantee that pred_taken sits on
    // control transfers only and that a jal carries its target.
    if (last.pred_taken && last.uop.cf == CF_NONE) begin
      fail($sformatf("pc %h: pred_taken on an instruction that is not a control transfer", record.pc));
    end
    if ((last.uop.cf == CF_JUMP || last.uop.cf == CF_CALL) && last.uop.cls == CLS_JUMP &&
        last.uop.op == OP_JAL && (!last.pred_taken || last.pred_target != next_pc)) begin
      fail($sformatf("pc %h: jal delivered without its target %h", record.pc, next_pc));
    end
    predicted = last.pred_taken ? last.pred_target : fall_through;
    if (predicted != next_pc) begin
      send_mispredict(last, fall_through, next_pc);
    end else if (flush_percent != 0 && last.uop.cf == CF_BRANCH && config_h.chance(StreamFlush, flush_percent)) begin
      flushes_sent++;
      send_mispredict(last, fall_through, next_pc);
    end
  endfunction

  function automatic longint unsigned record_pc();
    return trace_h.records[next_index].pc;
  endfunction

  function automatic void take_forced_fault(tb_record record, rename_uop_t r);
    uop_t  expected;
    string difference;
    expected   = flu_ref_model::fetch_fault_uop(record.pc, 0, r.uop.op == OP_FAULT_FETCH_PAGE, 0);
    difference = flu_ref_model::compare(expected, r.uop);
    if (difference != "") fail($sformatf("pc %h forced fetch fault: %s", record.pc, difference));
    if (r.uop.op == OP_FAULT_FETCH_PAGE) forced_page_faults++;
    else forced_access_faults++;
    send_redirect(RDR_REFETCH, record.pc, r, 1, record.priv, record);
  endfunction

  function automatic void take_uop(rename_uop_t r);
    tb_record record;
    uops_delivered++;
    if (fault_stop) uop_after_fault(r);
    if (r.uop.cls == CLS_VSET && r.vstate.unknown) kept_return[r.vstate.tag] = 0;

    if (discarding) begin
      uops_wrong_path++;
      if (check_wrong_path_faults && !fault_stop && r.uop.cls == CLS_FAULT && discard_end_cycle == '1) begin
        fault_stop    = 1;
        fault_stop_pc = r.pc;
        fault_stops++;
        wrong_path_fault_stops++;
      end
      if (wrong_path_percent != 0) wrong_path_resolve(r);
      return;
    end
    if (done) return;
    // Sync uop of the stack tracker
    if (r.uop.cls == CLS_ALU && r.uop.op == OP_SP_SYNC) begin
      sync_uops++;
      if (!config_h.sp_tracker_on) fail($sformatf("sync uop at pc %h with the tracker off", r.pc));
      if (tracker_disable_pending) begin
        if (model_sp_delta == 0 || int'($signed(r.uop.imm)) != model_sp_delta || r.sp_delta != '0 ||
            r.pc != record_pc()) begin
          fail($sformatf("sync uop of the disable at pc %h: imm %0d sp_delta %0d, expected %0d and 0 at %h", r.pc,
                         $signed(r.uop.imm), $signed(r.sp_delta), model_sp_delta, record_pc()));
        end
        tracker_disable_pending = 0;
        disable_syncs++;
        config_h.sp_tracker_on  = 0;
        model.sp_tracker_on     = 0;
        model_sp_delta          = 0;
        retired_sp_delta        = r.sp_delta;
        return;
      end
      retired_sp_delta = r.sp_delta;
      pending_sync     = r;
      sync_pending     = 1;
      return;
    end

    record = trace_h.records[next_index];
    if (current_uops.size() == 0 && r.pc != delivered_pc(record)) begin
      fail($sformatf("uop pc %h, expected %h (trace record %0d)", r.pc, delivered_pc(record), next_index));
      start_discard();
      return;
    end
    if (current_uops.size() != 0 && r.pc != current_uops[0].pc) begin
      fail($sformatf("uop pc %h inside the instruction at %h", r.pc, current_uops[0].pc));
    end
    if (accept_fetch_faults && current_uops.size() == 0 && !record.trap && r.uop.cls == CLS_FAULT &&
        (r.uop.op == OP_FAULT_FETCH_PAGE || r.uop.op == OP_FAULT_FETCH_ACCESS)) begin
      take_forced_fault(record, r);
      return;
    end
    if (check_kept_return) check_kept(r);
    current_uops.push_back(r);
    if (r.uop.last) finish_instruction();
  endfunction

  // The trap of a fault uop waits, and delivery must stop until it goes
  function automatic void hold_fault_trap(rename_uop_t fault);
    redirect_not_before = cycle + config_h.pick(StreamFault, fault_trap_delay, fault_trap_delay_max);
    fault_stop          = 1;
    fault_stop_pc       = fault.pc;
    fault_stop_ftq      = fault.ftq;
    fault_stop_cycle    = cycle;
    fault_stops++;
    if (fault_pc_stops.exists(fault.pc)) fault_pc_stops[fault.pc]++;
    else fault_pc_stops[fault.pc] = 1;
  endfunction

  function automatic void uop_after_fault(rename_uop_t r);
    if (uops_after_fault == 0 || faults_followed < fault_stops) begin
      fail($sformatf("uop at pc %h delivered after the fault uop at pc %h before the next redirect", r.pc,
                     fault_stop_pc));
      faults_followed = fault_stops;
      if (fault_pc_followed.exists(fault_stop_pc)) fault_pc_followed[fault_stop_pc]++;
      else fault_pc_followed[fault_stop_pc] = 1;
      followed_cycle.push_back(cycle);
      followed_fault_cycle.push_back(fault_stop_cycle);
      followed_fault_pc.push_back(fault_stop_pc);
      followed_fault_ftq.push_back(fault_stop_ftq);
      followed_pc.push_back(r.pc);
      followed_ftq.push_back(r.ftq);
    end
    uops_after_fault++;
  endfunction

  // Uops of a path restarted with a kept return of the echoed tag
  function automatic void check_kept(rename_uop_t r);
    if (!kept_restart) return;
    kept_checks++;
    // A new vsetvl may take the freed tag again, and ends the window
    if (r.uop.cls == CLS_VSET) begin
      kept_restart = 0;
      return;
    end
    if (r.vstate.unknown && r.vstate.tag == kept_restart_tag) begin
      if (kept_unknown_uops == 0) begin
        fail($sformatf("pc %h: vstate unknown with tag %0d after a restart that echoed that tag, whose return was kept",
                       r.pc, r.vstate.tag));
      end
      kept_unknown_uops++;
    end
  endfunction

  // A trap and the one vtype return still queued, the return due now
  function automatic bit vtype_trap_due();
    return pair_vtype_trap && redirect_queue.size() > 0 && redirect_queue[0].kind == RDR_TRAP &&
           resolve_queue.size() == 1 && resolve_queue[0].payload.kind == RES_VTYPE &&
           resolve_queue[0].not_before <= cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle process
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset) begin
        reset_uops        += cycle_uops;
        reset_empty_slots += cycle_empty_slots;
      end
      cycle_uops        = 0;
      cycle_empty_slots = 0;
      reset_state();
      in_reset = 1;
      rename_ready_o   <= 1'b0;
      resolve_valid_o  <= 1'b0;
      resolve_o        <= '0;
      retire_valid_o   <= 1'b0;
      retire_ftq_o     <= '0;
      redirect_valid_o <= 1'b0;
      redirect_o       <= '0;
    end else begin
      cycle++;

      if (in_reset) begin
        in_reset = 0;
        reset_release_cycle = cycle;
      end

      // First transfer after reset
      if (!started && enabled) begin
        tb_record first;
        rename_uop_t none;
        started = 1;
        first   = trace_h.records[0];
        none    = '0;
        send_redirect(RDR_TRAP, first.pc, none, 0, first.priv, null);
      end

      // Accepted transfers
      flushed = (redirect_valid_o && redirect_ready_i) ||
                (resolve_valid_o && resolve_ready_i && resolve_o.kind == RES_MISPREDICT);
      if (redirect_valid_o && redirect_ready_i) begin
        if (hold_kinds[redirect_queue[0].kind] && redirect_releases > 0) redirect_releases--;
        void'(redirect_queue.pop_front());
        redirects_sent++;
        step_in_force = redirect_o.single_step;
        if (step_in_force) stepped_redirects++;
        fault_stop   = 0;
        kept_restart = 0;
        restart_trap = 1;
        discard_end_cycle    = cycle + config_h.flush_shadow_cycles;
        redirect_first_valid = cycle;
      end
      if (resolve_valid_o && resolve_ready_i && redirect_valid_o && redirect_ready_i &&
          resolve_o.kind == RES_VTYPE && redirect_o.kind == RDR_TRAP) begin
        vtype_trap_pairs++;
      end
      if (resolve_valid_o && resolve_ready_i) begin
        tb_resolve_item item;
        item = resolve_queue[resolve_driven];
        resolve_queue.delete(resolve_driven);
        if (item.slow) slow_vtype_sent.push_back(cycle);
        if (item.mispredict && !item.wrong_path) begin
          resolutions_sent++;
          fault_stop       = 0;
          restart_trap     = 0;
          kept_restart     = item.payload.vstate.unknown && kept_return[item.payload.vstate.tag];
          kept_restart_tag = item.payload.vstate.tag;
          if (kept_restart) kept_restarts++;
          discard_end_cycle    = cycle + config_h.flush_shadow_cycles;
          redirect_first_valid = cycle;
        end else if (item.mispredict) begin
          fault_stop = 0;
        end else begin
          vtype_returns_sent++;
          kept_return[item.payload.vstate.tag] = 1;
          return_tag(item.payload.vstate.tag);
        end
      end
      if (retire_valid_o && retire_ready_i) begin
        retire_tags(retire_ftq_o);
        repeat (retire_span) void'(retire_queue.pop_front());
        retires_sent++;
      end

      // The block leaves reset two edges after rst_ni rises, and its events
      // are zero until then; its redirect ready tells when it is out
      cycle_uops        = 0;
      cycle_empty_slots = 0;
      if (rename_ready_o && redirect_ready_i) begin
        cycle_empty_slots = RenameWidth - $countones(rename_valid_i);
        empty_slots += cycle_empty_slots;
      end
      if (rename_ready_o && rename_valid_i != '0) cycle_uops = $countones(rename_valid_i);

      // A group held while ready is low keeps its mask and uops, unless a
      // redirect or mispredict transferred in that cycle
      if (hold_expected && (rename_valid_i != held_valid || rename_uop_i[0] != held_first)) begin
        fail("rename group changed while ready was low");
      end
      hold_expected = rename_valid_i != '0 && !rename_ready_o && !(redirect_valid_o && redirect_ready_i) &&
                      !(resolve_valid_o && resolve_ready_i && resolve_o.kind == RES_MISPREDICT);
      held_valid    = rename_valid_i;
      held_first    = rename_uop_i[0];

      // Rename group, valid mask contiguous from slot 0
      if (rst_ni && rename_valid_i != '0) begin
        if (((rename_valid_i + 1'b1) & rename_valid_i) != '0) begin
          fail($sformatf("rename valid mask %b is not contiguous from slot 0", rename_valid_i));
        end
        if (discarding && cycle > discard_end_cycle) begin
          discarding = 0;
          waiting_first_uop = 1;
        end
        if (waiting_first_uop) begin
          latency.push_back(int'(cycle - redirect_first_valid));
          latency_target.push_back(redirect_target);
          latency_instructions.push_back(instructions);
          latency_cycle.push_back(cycle);
          latency_trap.push_back(restart_trap);
          waiting_first_uop = 0;
          if (rename_uop_i[0].pc != redirect_target) begin
            fail($sformatf("first uop after a redirect at pc %h, expected %h",
                           rename_uop_i[0].pc, redirect_target));
          end
        end
        if (rename_ready_o) begin
          if (first_uop_cycle == 0) first_uop_cycle = cycle;
          last_uop_cycle = cycle;
          for (int slot = 0; slot < RenameWidth; slot++) begin
            if (rename_valid_i[slot]) begin
              rename_slots_filled++;
              check_order(rename_uop_i[slot]);
              take_uop(rename_uop_i[slot]);
            end
          end
        end
      end else if (discarding && cycle > discard_end_cycle) begin
        discarding = 0;
        waiting_first_uop = 1;
      end

      // A group taken in the cycle of a redirect is of the old path
      if (flushed) order_restart();

      // Drive the ports
      // A redirect goes after the retires and vtype returns queued before
      // it, because it frees the entries that they name
      if (redirect_queue.size() > 0 && retire_queue.size() == 0 && !redirect_held() && cycle >= redirect_not_before &&
          (resolve_queue.size() == 0 || vtype_trap_due())) begin
        if ((!redirect_valid_o || redirect_ready_i) && reset_first_offer_cycle <= reset_release_cycle) begin
          reset_first_offer_cycle = cycle + 1;
        end
        redirect_valid_o <= 1'b1;
        redirect_o       <= redirect_queue[0];
      end else begin
        redirect_valid_o <= 1'b0;
      end
      // A held resolution stays. Otherwise the head goes when due, or with
      // returns_any_order the first due item behind vtype returns not due.
      if (!(resolve_valid_o && !resolve_ready_i)) begin
        resolve_driven = -1;
        foreach (resolve_queue[i]) begin
          if (hold_resolutions) break;
          if (resolve_queue[i].not_before <= cycle) begin
            resolve_driven = i;
            break;
          end
          if (!returns_any_order || resolve_queue[i].payload.kind != RES_VTYPE) break;
        end
        if (resolve_driven >= 0) begin
          resolve_valid_o <= 1'b1;
          resolve_o       <= resolve_queue[resolve_driven].payload;
        end else begin
          resolve_driven  = 0;
          resolve_valid_o <= 1'b0;
        end
      end
      // A retire names the youngest of the due entries at the head of the
      // queue, so that entries due together retire in one transfer as a
      // wide back end retires them. A uop resolves, and a vsetvl gets its
      // return, before its entry retires. A retire held by ready low stays.
      if (!(retire_valid_o && !retire_ready_i)) begin
        retire_span = 0;
        for (int k = 0; k < retire_queue.size() && retire_span == k; k++) begin
          retire_blocked = retire_queue[k].not_before > cycle;
          foreach (resolve_queue[i]) begin
            if (!ftq_older(retire_queue[k].ftq, resolve_queue[i].payload.ftq)) retire_blocked = 1;
          end
          if (!retire_blocked) retire_span = k + 1;
        end
        if (retire_span > 0) begin
          retire_valid_o <= 1'b1;
          retire_ftq_o   <= retire_queue[retire_span-1].ftq;
        end else begin
          retire_valid_o <= 1'b0;
        end
      end
      rename_ready_o <= config_h.chance(StreamRename, config_h.rename_ready_percent) && !ready_hold;
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  function automatic real instructions_per_cycle();
    if (last_uop_cycle <= first_uop_cycle) return 0.0;
    return real'(instructions) / real'(last_uop_cycle - first_uop_cycle + 1);
  endfunction

  function automatic int unsigned max_latency();
    int unsigned worst;
    worst = 0;
    foreach (latency[i]) if (latency[i] > worst) worst = latency[i];
    return worst;
  endfunction

  // Mispredicts of one kind sent after the last mispredict of an instruction
  function automatic int unsigned mispredicts_after(longint unsigned pc, cf_type_e cf);
    int last;
    int unsigned count;
    last  = -1;
    count = 0;
    foreach (resolution_pc[i]) if (resolution_pc[i] == pc) last = i;
    if (last < 0) return 0;
    for (int i = last + 1; i < resolution_pc.size(); i++) if (resolution_cf[i] == cf) count++;
    return count;
  endfunction

  function automatic int unsigned mispredicts_of(longint unsigned pc);
    int unsigned count;
    count = 0;
    foreach (resolution_pc[i]) if (resolution_pc[i] == pc) count++;
    return count;
  endfunction

  function automatic void report();
    $display("backend: instructions %0d of %0d, uops %0d, wrong-path uops %0d, fused %0d, sync %0d",
             instructions, trace_h.records.size(), uops_delivered, uops_wrong_path, fused_pairs, sync_uops);
    $display("backend: resolutions %0d, redirects %0d, retires %0d, vtype returns %0d",
             resolutions_sent, redirects_sent, retires_sent, vtype_returns_sent);
    $display("backend: rename slots filled %0d over %0d cycles from the first uop",
             rename_slots_filled, (last_uop_cycle >= first_uop_cycle && first_uop_cycle != 0) ?
             last_uop_cycle - first_uop_cycle + 1 : 0);
    $display("backend: %0d redirects reached rename, worst %0d cycles", latency.size(), max_latency());
    $display("backend: fused pairs by kind %0d %0d %0d %0d %0d %0d %0d, %0d sp_delta checks, %0d injected refetches",
             fused_kinds[1], fused_kinds[2], fused_kinds[3], fused_kinds[4], fused_kinds[5], fused_kinds[6],
             fused_kinds[7], sp_delta_checks, refetches_injected);
    $display("backend: %0d uops checked for order at rename, %0d order errors", order_checks, order_errors);
    $display("backend: %0d injected traps, %0d handler records", traps_injected, handler_records);
    $display("backend: %0d redirects with single_step, %0d fused uops under it", stepped_redirects, stepped_fused);
    $display("backend: %0d restarts of unretired instructions behind entries retired for them, %0d of them straddling",
             restarts_retiring, restarts_straddling);
  endfunction

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  rename_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rename_valid_i))
    else begin
      error_count++;
      $error("backend: rename valid unknown");
    end


endmodule

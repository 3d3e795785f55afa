// ============================================================================
// tb_bpu.sv
// Branch predictor unit testbench with FTQ and program models
// ============================================================================

module tb_bpu;

  import flu_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned PtrSpan = 2 * FtqDepth;
  localparam int unsigned BubbleBins = 4;
  localparam int unsigned SweepCycles = 512;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni;

  always #5 clk_i = ~clk_i;

  cfg_t                          cfg;
  logic        [PredWindows-1:0] bp_alloc_valid;
  bp_window_t                    bp_alloc         [PredWindows];
  logic                          bp_alloc_ready;
  ftq_ptr_t                      bp_alloc_ftq;
  logic                          bp1_update_valid;
  bp_update_t                    bp1_update;
  logic        [PredWindows-1:0] bp2_update_valid;
  bp_update_t                    bp2_update       [PredWindows];
  logic                          bp_restart_valid;
  bp_restart_t                   bp_restart;
  logic                          bp_train_valid;
  bp_train_t                     bp_train;
  logic                          bp_train_ready;
  logic                          bp1_override;
  logic                          bp2_override;
  logic                          sweep_busy;

  flu_bpu u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .bp_alloc_valid_o  (bp_alloc_valid),
      .bp_alloc_o        (bp_alloc),
      .bp_alloc_ready_i  (bp_alloc_ready),
      .bp_alloc_ftq_i    (bp_alloc_ftq),
      .bp1_update_valid_o(bp1_update_valid),
      .bp1_update_o      (bp1_update),
      .bp2_update_valid_o(bp2_update_valid),
      .bp2_update_o      (bp2_update),
      .bp_restart_valid_i(bp_restart_valid),
      .bp_restart_i      (bp_restart),
      .bp_train_valid_i  (bp_train_valid),
      .bp_train_i        (bp_train),
      .bp_train_ready_o  (bp_train_ready),
      .bp1_override_o    (bp1_override),
      .bp2_override_o    (bp2_override),
      .sweep_busy_o      (sweep_busy)
  );

  // --------------------------------------------------------------------------
  // Program model
  // --------------------------------------------------------------------------

  // Every instruction is 4 bytes at a 4-byte boundary, so none straddles a
  // window. Addresses not in the table are plain instructions.
  typedef struct {
    cf_type_e        cf;
    longint unsigned target;
    int              period;
    int              taken_count;
    longint unsigned targets[4];
    int              target_count;
    int              count;
  } inst_t;

  inst_t           prog       [longint unsigned];
  longint unsigned arch_pc;
  ghist_t          arch_ghist;
  longint unsigned arch_ras   [$];

  function automatic void prog_clear();
    prog.delete();
  endfunction

  function automatic void add_inst(longint unsigned addr, cf_type_e cf, longint unsigned target,
                                   int period, int taken_count);
    inst_t inst;
    inst.cf           = cf;
    inst.target       = target;
    inst.period       = period;
    inst.taken_count  = taken_count;
    inst.target_count = 0;
    inst.count        = 0;
    for (int i = 0; i < 4; i++) inst.targets[i] = 0;
    prog[addr] = inst;
  endfunction

  function automatic void add_branch(longint unsigned addr, longint unsigned target, int period,
                                     int taken_count);
    add_inst(addr, CF_BRANCH, target, period, taken_count);
  endfunction

  function automatic void add_indirect(longint unsigned addr, cf_type_e cf, longint unsigned t0,
                                       longint unsigned t1, longint unsigned t2);
    add_inst(addr, cf, t0, 0, 0);
    prog[addr].targets[0]   = t0;
    prog[addr].targets[1]   = t1;
    prog[addr].targets[2]   = t2;
    prog[addr].target_count = 3;
  endfunction

  // A period of zero gives a pseudo-random pattern
  function automatic bit inst_taken(longint unsigned addr);
    inst_t inst = prog[addr];
    longint unsigned mix;
    if (inst.cf != CF_BRANCH) return 1'b1;
    if (inst.period == 0) begin
      mix = (longint'(inst.count) * 64'd2654435761) ^ (addr * 64'd40503);
      mix = mix ^ (mix >> 13);
      return mix[7];
    end
    return (inst.count % inst.period) < inst.taken_count;
  endfunction

  function automatic longint unsigned inst_target(longint unsigned addr);
    inst_t inst = prog[addr];
    case (inst.cf)
      CF_RET:              return (arch_ras.size() != 0) ? arch_ras[$] : 64'h0;
      CF_IND, CF_IND_CALL: return inst.targets[inst.count%inst.target_count];
      default:             return inst.target;
    endcase
  endfunction

  function automatic longint unsigned window_of(longint unsigned pc);
    return pc & ~(64'(WindowBytes) - 64'd1);
  endfunction

  function automatic int parcel_of(longint unsigned addr);
    return int'((addr - window_of(addr)) >> 1) + 1;
  endfunction

  // True end of the entry starting at pc, from the current program state
  task automatic truth(input longint unsigned pc, output int last, output bit taken,
                       output cf_type_e cf, output longint unsigned target,
                       output longint unsigned inst_addr);
    longint unsigned base = window_of(pc);
    last      = Parcels - 1;
    taken     = 1'b0;
    cf        = CF_NONE;
    target    = base + 64'(WindowBytes);
    inst_addr = 0;
    for (longint unsigned addr = pc; addr < base + 64'(WindowBytes); addr += 4) begin
      if (prog.exists(addr) && inst_taken(addr)) begin
        last      = parcel_of(addr);
        taken     = 1'b1;
        cf        = prog[addr].cf;
        target    = inst_target(addr);
        inst_addr = addr;
        return;
      end
    end
  endtask

  // Executes the instructions of [pc, last parcel]
  task automatic commit(input longint unsigned pc, input int last, output logic [Parcels-1:0] mask);
    longint unsigned base = window_of(pc);
    mask = '0;
    for (longint unsigned addr = pc; addr < base + 64'(WindowBytes); addr += 4) begin
      if (parcel_of(addr) > last) break;
      if (prog.exists(addr)) begin
        mask[parcel_of(addr)] = 1'b1;
        if (inst_taken(addr)) begin
          if ((prog[addr].cf == CF_CALL) || (prog[addr].cf == CF_IND_CALL)) begin
            arch_ras.push_back(addr + 4);
          end else if ((prog[addr].cf == CF_RET) && (arch_ras.size() != 0)) begin
            void'(arch_ras.pop_back());
          end
        end
        prog[addr].count++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // FTQ model
  // --------------------------------------------------------------------------

  typedef struct {
    bit         valid;
    bit         final_done;
    bp_window_t window;
    bp_ckpt_t   ckpt;
    bp_meta_t   meta;
    int         alloc_cycle;
    int         final_cycle;
    bit         bp1_fixed;
    bit         bp2_fixed;
  } entry_t;

  entry_t          ftq               [   PtrSpan];
  int              tail;
  int              exec_ptr;
  int              head;
  bp_train_t       retire_q          [         $];
  int              cycle;
  int              stall_prefix      [         $];
  bit              active;

  // Knobs
  bit              train_on;
  int              exec_delay;
  int              ready_percent;
  int              restart_pending;
  bp_restart_t     restart_next;

  // Statistics
  int              mp_branch;
  int              mp_return;
  int              mp_indirect;
  int              mp_jump;
  int              mp_loop_exit;
  int              executed;
  int              bubbles           [BubbleBins] [BubbleBins];
  int              stolen;
  int              bp1_overrides;
  int              repairs_taken;
  int              repairs_not_taken;
  int              bp2_overrides;
  int              errors;
  bit              last_taken_valid;
  int              last_taken_alloc;
  int              last_taken_class;
  int              watch_addr;
  longint unsigned loop_exit_addr;

  function automatic int ptr_add(int ptr, int step);
    return (ptr + step) % PtrSpan;
  endfunction

  function automatic int ptr_diff(int a, int b);
    return (a - b + PtrSpan) % PtrSpan;
  endfunction

  function automatic ftq_ptr_t to_ptr(int ptr);
    return ftq_ptr_t'(ptr);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic clear_stats();
    mp_branch         = 0;
    mp_return         = 0;
    mp_indirect       = 0;
    mp_jump           = 0;
    mp_loop_exit      = 0;
    executed          = 0;
    stolen            = 0;
    bp1_overrides     = 0;
    repairs_taken     = 0;
    repairs_not_taken = 0;
    bp2_overrides     = 0;
    for (int i = 0; i < BubbleBins; i++) begin
      for (int j = 0; j < BubbleBins; j++) bubbles[i][j] = 0;
    end
  endtask

  task automatic model_reset();
    for (int i = 0; i < PtrSpan; i++) ftq[i].valid = 1'b0;
    tail     = 0;
    exec_ptr = 0;
    head     = 0;
    retire_q.delete();
    arch_ras.delete();
    arch_ghist       = '0;
    active           = 1'b0;
    restart_pending  = 0;
    last_taken_valid = 1'b0;
    foreach (prog[addr]) prog[addr].count = 0;
  endtask

  // Queues a restart for the next cycle
  task automatic request_restart(input longint unsigned pc, input bp_ckpt_t ckpt, input bit apply,
                                 input cf_type_e cf, input bit taken,
                                 input longint unsigned return_addr);
    if (apply && taken) repairs_taken++;
    if (apply && !taken) repairs_not_taken++;
    restart_pending          = 1;
    restart_next             = '0;
    restart_next.pc          = vaddr_t'(pc);
    restart_next.next_ftq    = to_ptr(tail);
    restart_next.ckpt        = ckpt;
    restart_next.apply       = apply;
    restart_next.cf          = cf;
    restart_next.taken       = taken;
    restart_next.return_addr = vaddr_t'(return_addr);
    last_taken_valid         = 1'b0;
  endtask

  function automatic int stalls_between(int from, int to);
    if ((from < 0) || (to > stall_prefix.size()) || (from + 1 >= to)) return 0;
    return stall_prefix[to-1] - stall_prefix[from];
  endfunction

  // Checks one final entry against the program and retires it
  task automatic execute_entry(output bit redirected);
    entry_t                        entry;
    int                            last;
    bit                            taken;
    cf_type_e                      cf;
    longint unsigned               target;
    longint unsigned               inst_addr;
    longint unsigned               base;
    int                            pred_pos;
    int                            true_pos;
    int                            cut;
    bit                            cut_taken;
    cf_type_e                      cut_cf;
    longint unsigned               cut_target;
    longint unsigned               next_pc;
    bit                            mispredict;
    logic            [Parcels-1:0] mask;
    bp_train_t                     record;
    int                            bubble_class;
    int                            gap;

    entry      = ftq[exec_ptr%PtrSpan];
    redirected = 1'b0;
    base       = window_of(64'(entry.window.pc));

    if (longint'(entry.window.pc) != arch_pc) begin
      fail($sformatf("entry pc %h, program at %h", entry.window.pc, arch_pc));
    end
    if (entry.ckpt.ghist != arch_ghist) begin
      fail($sformatf(
           "entry %h history %h, expected %h", entry.window.pc, entry.ckpt.ghist, arch_ghist));
    end

    truth(arch_pc, last, taken, cf, target, inst_addr);
    pred_pos   = entry.window.taken ? int'(entry.window.end_parcel) : Parcels;
    true_pos   = taken ? last : Parcels;

    mispredict = 1'b0;
    cut        = last;
    cut_taken  = taken;
    cut_cf     = cf;
    cut_target = target;
    next_pc    = target;

    if (true_pos < pred_pos) begin
      mispredict = 1'b1;
    end else if (pred_pos < true_pos) begin
      // Predicted taken where the program falls through
      mispredict = 1'b1;
      cut        = pred_pos;
      cut_taken  = 1'b0;
      cut_cf     = CF_NONE;
      next_pc    = base + 2 * (longint'(pred_pos) + 1);
      cut_target = next_pc;
      if (prog.exists(next_pc - 4)) begin
        cut_cf = prog[next_pc-4].cf;
      end else begin
        fail($sformatf("taken prediction at %h parcel %0d names no instruction", base, pred_pos));
      end
    end else if (taken && ((longint'(entry.window.target) != target)
                           || (entry.window.cf != cf))) begin
      mispredict = 1'b1;
    end

    if (mispredict) begin
      if (cut_cf == CF_BRANCH) mp_branch++;
      else if (cut_cf == CF_RET) mp_return++;
      else if ((cut_cf == CF_IND) || (cut_cf == CF_IND_CALL)) mp_indirect++;
      else mp_jump++;
      if ((inst_addr == loop_exit_addr) || (next_pc == loop_exit_addr + 4)) mp_loop_exit++;
    end

    // Taken-branch cost, from the allocation cycles of this entry and the next
    if (last_taken_valid) begin
      gap = entry.alloc_cycle - last_taken_alloc - 1 -
          stalls_between(last_taken_alloc, entry.alloc_cycle);
      if (gap >= BubbleBins) gap = BubbleBins - 1;
      if (gap < 0) gap = 0;
      bubbles[last_taken_class][gap]++;
    end
    last_taken_valid = 1'b0;

    commit(arch_pc, cut, mask);
    executed++;

    record                   = '0;
    record.pc                = entry.window.pc;
    record.end_parcel        = parcel_t'(cut);
    record.taken             = cut_taken;
    record.cf                = cut_cf;
    record.target            = vaddr_t'(cut_target);
    record.branch_mask       = mask;
    // Decode cuts at direct jumps without marking a mispredict
    record.mispredict        = mispredict && (cut_cf != CF_JUMP) && (cut_cf != CF_CALL);
    record.mispredict_parcel = mispredict ? parcel_t'(cut) : '0;
    record.ghist             = entry.ckpt.ghist;
    record.meta              = entry.meta;
    retire_q.push_back(record);

    arch_ghist = {arch_ghist[GhistWidth-2:0], cut_taken};
    arch_pc    = next_pc;

    if (mispredict) begin
      tail       = ptr_add(exec_ptr, 1);
      redirected = 1'b1;
      request_restart(next_pc, entry.ckpt, 1'b1, cut_cf, cut_taken,
                      (cut_cf == CF_CALL || cut_cf == CF_IND_CALL) ? inst_addr + 4 : 0);
    end else if (taken) begin
      bubble_class     = entry.bp2_fixed ? 2 : entry.bp1_fixed ? 1 : 0;
      last_taken_valid = 1'b1;
      last_taken_alloc = entry.alloc_cycle;
      last_taken_class = bubble_class;
    end
    exec_ptr = ptr_add(exec_ptr, 1);
  endtask

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  bit blocked;

  task automatic sample_cycle();
    int count;
    int slot;
    bit redirected;
    bit override_seen;

    override_seen = bp1_override || bp2_override;
    bp1_overrides += int'(bp1_override);
    bp2_overrides += int'(bp2_override);

    // A cycle without allocation must have a reason
    blocked = !bp_alloc_ready;
    if (bp_alloc_ready && (active || bp_restart_valid) && !override_seen
        && (bp_alloc_valid == '0)) begin
      if (bp_train_ready) begin
        fail("prediction cycle lost while the update buffer had room");
      end
      stolen++;
      blocked = 1'b1;
    end
    stall_prefix.push_back(((stall_prefix.size() != 0) ? stall_prefix[$] : 0) + int'(blocked));

    if (!active && !bp_restart_valid && (bp_alloc_valid != '0)) begin
      fail("allocation before the first restart");
    end
    if (bp_restart_valid) begin
      active = 1'b1;
      if (bp_alloc_ready && !bp_alloc_valid[0] && bp_train_ready) begin
        fail("restart cycle did not allocate");
      end
      if (bp_alloc_valid[0] && (bp_alloc[0].pc != bp_restart.pc)) begin
        fail("first entry after restart is not at the restart pc");
      end
    end
    if (sweep_busy && (bp_alloc_valid != '0)) begin
      for (int w = 0; w < PredWindows; w++) begin
        if (bp_alloc_valid[w] && bp_alloc[w].taken) fail("taken prediction during the sweep");
      end
    end

    // Training handshake
    if (bp_train_valid && bp_train_ready) begin
      void'(retire_q.pop_front());
      head = ptr_add(head, 1);
    end

    // BP2 final entries
    for (int w = 0; w < PredWindows; w++) begin
      if (bp2_update_valid[w]) begin
        slot = int'(bp2_update[w].ftq);
        if (!ftq[slot].valid || ftq[slot].final_done || (ptr_diff(
                slot, exec_ptr
            ) >= ptr_diff(
                tail, exec_ptr
            ))) begin
          fail($sformatf("BP2 update of entry %0d not in flight", slot));
        end
        ftq[slot].window      = bp2_update[w].window;
        ftq[slot].ckpt        = bp2_update[w].ckpt;
        ftq[slot].meta        = bp2_update[w].meta;
        ftq[slot].final_done  = 1'b1;
        ftq[slot].final_cycle = cycle;
        if (bp2_update[w].overrides) begin
          ftq[slot].bp2_fixed = 1'b1;
          tail = ptr_add(slot, 1);
        end
      end
    end
    if (bp2_override != (|bp2_update_valid && (bp2_update[0].overrides
                                               || bp2_update[1].overrides
                                               || bp2_update[2].overrides))) begin
      fail("BP2 override event does not match the updates");
    end

    // BP1 correction
    if (bp1_update_valid) begin
      slot = int'(bp1_update.ftq);
      if (!ftq[slot].valid || ftq[slot].final_done) begin
        fail($sformatf("BP1 update of entry %0d not in flight", slot));
      end
      ftq[slot].window    = bp1_update.window;
      ftq[slot].bp1_fixed = 1'b1;
      if (bp1_update.overrides) tail = ptr_add(slot, 1);
    end
    if (bp1_override != bp1_update_valid) fail("BP1 override event does not match the update");

    // Allocation
    if (bp_alloc_valid != '0) begin
      if (!bp_alloc_ready) fail("allocation without ready");
      count = 0;
      for (int w = 0; w < PredWindows; w++) begin
        if (bp_alloc_valid[w]) begin
          slot                  = ptr_add(tail, w);
          ftq[slot].final_done  = 1'b0;
          ftq[slot].ckpt        = '0;
          ftq[slot].meta        = '0;
          ftq[slot].final_cycle = 0;
          ftq[slot].bp1_fixed   = 1'b0;
          ftq[slot].bp2_fixed   = 1'b0;
          ftq[slot].valid       = 1'b1;
          ftq[slot].window      = bp_alloc[w];
          ftq[slot].alloc_cycle = cycle;
          count++;
        end
      end
      tail = ptr_add(tail, count);
    end

    // Execution in program order
    count = 0;
    while ((exec_ptr != tail) && ftq[exec_ptr].final_done
           && (cycle >= ftq[exec_ptr].final_cycle + exec_delay) && (count < PredWindows)) begin
      execute_entry(redirected);
      count++;
      if (redirected) break;
    end

    // Retire without training
    if (!train_on) begin
      for (int i = 0; (i < PredWindows) && (retire_q.size() != 0); i++) begin
        void'(retire_q.pop_front());
        head = ptr_add(head, 1);
      end
    end
  endtask

  task automatic drive_cycle();
    bp_restart_valid = 1'b0;
    bp_restart       = '0;
    if (restart_pending != 0) begin
      bp_restart_valid = 1'b1;
      bp_restart       = restart_next;
      restart_pending  = 0;
    end
    bp_alloc_ftq = to_ptr(tail);
    bp_alloc_ready = (ptr_diff(tail, head) + PredWindows <= FtqDepth) &&
        (($urandom % 100) < ready_percent);
    bp_train_valid = train_on && (retire_q.size() != 0);
    bp_train = (retire_q.size() != 0) ? retire_q[0] : '0;
  endtask

  task automatic run(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk_i);
      sample_cycle();
      @(posedge clk_i);
      #1;
      cycle++;
      drive_cycle();
      if (cycle > MaxCycles) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  endtask

  // Resets the DUT and the model, then restarts at pc in the first cycle
  task automatic reset_and_start(input longint unsigned pc, input bit wait_sweep);
    rst_ni = 1'b0;
    bp_restart_valid = 1'b0;
    bp_train_valid = 1'b0;
    bp_alloc_ready = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    model_reset();
    arch_pc = pc;
    rst_ni  = 1'b1;
    request_restart(pc, '0, 1'b0, CF_NONE, 1'b0, 0);
    drive_cycle();
    if (wait_sweep) run(SweepCycles + 8);
  endtask

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------

  localparam longint unsigned Code = 64'h0000_1000;

  task automatic program_loop(input int trips);
    prog_clear();
    add_branch(Code + 8, Code, trips, trips - 1);
    add_inst(Code + 12, CF_JUMP, Code, 1, 1);
    loop_exit_addr = Code + 8;
  endtask

  // Twelve instructions from offset, backward branch last
  task automatic program_dr1(input longint unsigned offset);
    prog_clear();
    add_branch(Code + offset + 44, Code + offset, 1000000, 999999);
    loop_exit_addr = 0;
  endtask

  // Inner loop of the given trip count; the exit falls through to the
  // next window, which jumps back
  task automatic program_nested_loop(input int trips);
    prog_clear();
    add_branch(Code + 16, Code, trips, trips - 1);
    add_inst(Code + 36, CF_JUMP, Code, 1, 1);
    loop_exit_addr = Code + 16;
  endtask

  // Six nested calls; the deepest function holds an irregular branch
  task automatic program_calls();
    longint unsigned func;
    prog_clear();
    add_inst(Code + 0, CF_CALL, Code + 64'h100, 1, 1);
    add_inst(Code + 4, CF_JUMP, Code, 1, 1);
    for (int level = 1; level <= 6; level++) begin
      func = Code + 64'h100 * level;
      if (level < 6) begin
        // A wrong-path return into this function pushes over the old top
        add_inst(func + 8, CF_CALL, func + 64'h100, 1, 1);
        add_inst(func + 12, CF_CALL, Code + 64'h800, 1, 1);
        add_inst(func + 16, CF_RET, 0, 1, 1);
      end else begin
        add_branch(func + 4, func + 64'h40, 0, 0);
        add_inst(func + 12, CF_RET, 0, 1, 1);
        // Taken path calls a leaf and returns through another exit
        add_inst(func + 64'h40, CF_CALL, Code + 64'h800, 1, 1);
        add_inst(func + 64'h44, CF_RET, 0, 1, 1);
      end
    end
    add_inst(Code + 64'h800, CF_RET, 0, 1, 1);
    loop_exit_addr = 0;
  endtask

  // Dispatch loop whose target follows a branch pattern of period three
  task automatic program_indirect();
    prog_clear();
    add_branch(Code + 4, Code + 64'h20, 3, 1);
    add_inst(Code + 8, CF_JUMP, Code + 64'h40, 1, 1);
    add_inst(Code + 64'h24, CF_JUMP, Code + 64'h40, 1, 1);
    add_indirect(Code + 64'h44, CF_IND, Code + 64'h100, Code + 64'h140, Code + 64'h180);
    // The three targets leave one, two and three history bits
    add_inst(Code + 64'h104, CF_JUMP, Code, 1, 1);
    add_inst(Code + 64'h168, CF_JUMP, Code, 1, 1);
    add_inst(Code + 64'h1c4, CF_JUMP, Code, 1, 1);
    loop_exit_addr = 0;
  endtask

  // One function called from two sites in turn
  task automatic program_two_callers();
    prog_clear();
    add_inst(Code + 0, CF_CALL, Code + 64'h200, 1, 1);
    add_inst(Code + 64'h40, CF_CALL, Code + 64'h200, 1, 1);
    add_inst(Code + 64'h44, CF_JUMP, Code, 1, 1);
    add_inst(Code + 4, CF_JUMP, Code + 64'h40, 1, 1);
    add_inst(Code + 64'h20c, CF_RET, 0, 1, 1);
    loop_exit_addr = 0;
  endtask

  // Mixed random program of loops, calls and jumps
  task automatic program_random();
    longint unsigned addr;
    longint unsigned skip;
    int unsigned     slot;
    int              kind;
    prog_clear();
    for (longint unsigned block = 0; block < 24; block++) begin
      slot = $urandom % 6;
      skip = 64'($urandom % 3);
      addr = Code + 64'h80 * block + 64'(slot) * 4;
      kind = int'($urandom % 5);
      case (kind)
        0: add_branch(addr, Code + 64'h80 * block, int'(2 + $urandom % 6), int'(1 + $urandom % 2));
        1: add_branch(addr, Code + 64'h80 * ((block + 1) % 24), 0, 0);
        2: add_inst(addr, CF_JUMP, Code + 64'h80 * ((block + 1 + skip) % 24), 1, 1);
        3: begin
          add_inst(addr, CF_CALL, Code + 64'h2000, 1, 1);
        end
        default: add_branch(addr, Code + 64'h80 * ((block + 2) % 24), 4, 3);
      endcase
      add_inst(Code + 64'h80 * block + 64'h60, CF_JUMP, Code + 64'h80 * ((block + 1) % 24), 1, 1);
    end
    add_inst(Code + 64'h2008, CF_RET, 0, 1, 1);
    loop_exit_addr = 0;
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  task automatic expect_value(input string what, input int actual, input int expected);
    if (actual != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
    end else begin
      $display("  %s: %0d", what, actual);
    end
  endtask

  task automatic expect_at_least(input string what, input int actual, input int bound);
    if (actual < bound) begin
      fail($sformatf("%s: %0d, expected at least %0d", what, actual, bound));
    end else begin
      $display("  %s: %0d (at least %0d)", what, actual, bound);
    end
  endtask

  task automatic expect_at_most(input string what, input int actual, input int bound);
    if (actual > bound) begin
      fail($sformatf("%s: %0d, expected at most %0d", what, actual, bound));
    end else begin
      $display("  %s: %0d (at most %0d)", what, actual, bound);
    end
  endtask

  function automatic int bubble_total(input int bubble_class);
    int total = 0;
    for (int i = 0; i < BubbleBins; i++) total += bubbles[bubble_class][i];
    return total;
  endfunction

  task automatic default_knobs();
    cfg           = '0;
    train_on      = 1'b1;
    exec_delay    = 2;
    ready_percent = 100;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_idle_and_first_restart();
    $display("test: idle after reset, restart in the first cycle");
    default_knobs();
    program_loop(1000);
    rst_ni = 1'b0;
    bp_restart_valid = 1'b0;
    bp_train_valid = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    model_reset();
    arch_pc = Code;
    rst_ni = 1'b1;
    bp_alloc_ready = 1'b1;
    bp_alloc_ftq = '0;
    run(20);
    expect_value("allocations before the restart", int'(tail), 0);
    request_restart(Code, '0, 1'b0, CF_NONE, 1'b0, 0);
    drive_cycle();
    run(SweepCycles + 400);
    expect_at_least("entries executed", executed, 100);

    // Restart in the very first cycle after reset
    reset_and_start(Code, 1'b0);
    if (!sweep_busy) fail("sweep not busy after reset");
    run(1);
    expect_value("entries allocated in the first cycle after reset", int'(tail), PredWindows);
    run(SweepCycles + 200);
    if (sweep_busy) fail("sweep still busy");
  endtask

  // A loop restarted by a mispredict in every pass, retiring and training
  // while the sweep runs, must keep its pace until the sweep ends
  task automatic test_sweep_retire();
    int ready_low;
    int sweep_cycles_seen;
    $display("test: retire and restarts during the table sweep");
    default_knobs();
    program_loop(1000000);
    reset_and_start(Code, 1'b0);
    run(2);
    clear_stats();
    ready_low         = 0;
    sweep_cycles_seen = 0;
    while (sweep_busy && (sweep_cycles_seen < SweepCycles)) begin
      run(1);
      sweep_cycles_seen++;
      if (sweep_busy && !bp_train_ready) ready_low++;
    end
    $display("  measured: %0d entries executed, %0d loop mispredicts in %0d sweep cycles",
             executed, mp_branch, sweep_cycles_seen);
    expect_value("sweep cycles with the update buffer not ready", ready_low, 0);
    expect_at_least("entries executed during the sweep", executed, sweep_cycles_seen / 6);
    run(200);
    expect_value("sweep still busy", int'(sweep_busy), 0);
  endtask

  task automatic test_l0_bubbles();
    $display("test: taken loop branch from the L0 BTB");
    default_knobs();
    program_loop(1000000);
    reset_and_start(Code, 1'b1);
    run(600);
    clear_stats();
    train_on = 1'b0;
    run(600);
    expect_at_least("taken entries from L0 (no override)", bubble_total(0), 300);
    expect_value("L0 taken entries with a bubble", bubble_total(0) - bubbles[0][0], 0);
    expect_value("mispredicts after warm-up", mp_branch + mp_jump, 0);
    $display("  measured: L0 hit costs 0 bubbles on %0d taken entries", bubbles[0][0]);
  endtask

  task automatic test_btb_bubbles();
    $display("test: taken branches from the main BTB with the L0 BTB off");
    default_knobs();
    cfg.l0_btb_off = 1'b1;
    program_loop(1000000);
    reset_and_start(Code, 1'b1);
    run(600);
    clear_stats();
    train_on = 1'b0;
    run(600);
    expect_at_least("taken entries fixed in BP1", bubble_total(1), 150);
    expect_value("BP1 taken entries without exactly one bubble", bubble_total(1) - bubbles[1][1],
                 0);
    expect_value("taken entries from L0", bubble_total(0), 0);
    $display("  measured: main-BTB hit costs 1 bubble on %0d taken entries", bubbles[1][1]);

    // Turning L0 back on takes effect at the next entry boundary
    cfg.l0_btb_off = 1'b0;
    run(100);
    clear_stats();
    run(300);
    expect_value("BP1 overrides after L0 is turned on", bubble_total(1), 0);
    expect_at_least("L0 taken entries after L0 is turned on", bubbles[0][0], 100);
  endtask

  task automatic test_dr1();
    $display("test: twelve-instruction loop at every 4-byte head offset");
    for (longint unsigned offset = 0; offset < 64'(WindowBytes); offset += 4) begin
      default_knobs();
      program_dr1(offset);
      reset_and_start(Code + offset, 1'b1);
      run(500);
      clear_stats();
      train_on = 1'b0;
      run(300);
      $display("  offset %0d: %0d iterations, %0d with zero bubbles", offset, bubble_total(0),
               bubbles[0][0]);
      expect_at_least("iterations in 300 cycles", bubble_total(0), 280);
      expect_value("iterations with a bubble", bubble_total(0) - bubbles[0][0] + bubble_total(1
                   ) + bubble_total(2), 0);
    end
  endtask

  task automatic test_loop_learning();
    $display("test: loop exit learned from history");
    default_knobs();
    program_nested_loop(4);
    reset_and_start(Code, 1'b1);
    run(3000);
    clear_stats();
    run(1000);
    expect_at_least("entries executed", executed, 300);
    expect_value("loop exit mispredicts after learning", mp_loop_exit, 0);
    expect_at_least("BP2 overrides (TAGE against bimodal)", bp2_overrides, 20);

    $display("test: same loop with TAGE off (bimodal only)");
    default_knobs();
    cfg.tage_off = 1'b1;
    program_nested_loop(4);
    reset_and_start(Code, 1'b1);
    run(3000);
    clear_stats();
    run(1000);
    expect_at_least("loop exit mispredicts, bimodal only", mp_loop_exit, 20);
  endtask

  task automatic test_ras();
    $display("test: nested calls with mispredicts in the deepest function");
    default_knobs();
    exec_delay = 4;
    program_calls();
    reset_and_start(Code, 1'b1);
    run(3000);
    clear_stats();
    run(3000);
    expect_at_least("irregular branch mispredicts (repairs)", mp_branch, 20);
    expect_at_least("history repairs shifting in taken", repairs_taken, 5);
    expect_at_least("history repairs shifting in not taken", repairs_not_taken, 5);
    expect_value("return mispredicts", mp_return, 0);

    $display("test: one function, two callers");
    default_knobs();
    program_two_callers();
    reset_and_start(Code, 1'b1);
    run(1000);
    clear_stats();
    run(1000);
    expect_value("return mispredicts, RAS on", mp_return, 0);
    cfg.ras_off = 1'b1;
    run(200);
    clear_stats();
    run(1000);
    expect_at_least("return mispredicts, RAS off", mp_return, 20);
  endtask

  task automatic test_indirect();
    int on_count;
    $display("test: indirect jump with three targets");
    default_knobs();
    program_indirect();
    reset_and_start(Code, 1'b1);
    run(4000);
    clear_stats();
    run(2000);
    on_count = mp_indirect;
    expect_at_least("entries executed", executed, 500);
    expect_at_most("indirect mispredicts, predictor on", mp_indirect, 2);

    default_knobs();
    cfg.ind_off = 1'b1;
    program_indirect();
    reset_and_start(Code, 1'b1);
    run(4000);
    clear_stats();
    run(2000);
    expect_at_least("indirect mispredicts, predictor off", mp_indirect, on_count + 50);
  endtask

  task automatic test_update_full();
    $display("test: irregular branches keep the update buffer full");
    default_knobs();
    exec_delay = 6;
    // Bimodal counters alone keep missing the random program's irregular
    // branches, so records arrive faster than the banks free up
    program_random();
    cfg.tage_off = 1'b1;
    reset_and_start(Code, 1'b1);
    clear_stats();
    run(4000);
    expect_at_least("entries executed", executed, 500);
    expect_at_least("prediction cycles taken by a full buffer", stolen, 1);
  endtask

  task automatic test_reset_mid_traffic();
    $display("test: reset in mid-traffic, restart in the first cycle after");
    default_knobs();
    ready_percent = 70;
    program_random();
    reset_and_start(Code, 1'b1);
    run(1500);
    reset_and_start(Code, 1'b0);
    clear_stats();
    run(2500);
    expect_at_least("entries executed after the reset", executed, 300);
  endtask

  task automatic test_random(input int cycles);
    $display("test: random program with backpressure");
    default_knobs();
    ready_percent = 60 + $urandom % 41;
    exec_delay    = $urandom % 6;
    cfg.l0_btb_off = ($urandom % 4) == 0;
    cfg.tage_off   = ($urandom % 4) == 0;
    program_random();
    $display("  ready %0d%%, execution delay %0d, L0 off %0d, TAGE off %0d", ready_percent,
             exec_delay, cfg.l0_btb_off, cfg.tage_off);
    reset_and_start(Code, 1'b1);
    clear_stats();
    run(cycles);
    expect_at_least("entries executed", executed, cycles / 20);
    $display("  mispredicts: branch %0d, return %0d, indirect %0d, jump %0d", mp_branch, mp_return,
             mp_indirect, mp_jump);
    $display("  overrides: BP1 %0d, BP2 %0d; cycles taken by a full buffer %0d", bp1_overrides,
             bp2_overrides, stolen);
    $display("  history repairs: %0d shifting in taken, %0d shifting in not taken", repairs_taken,
             repairs_not_taken);
  endtask

  // Bimodal training rule. Records are written by hand with the meta of
  // real predictions, one taken with TAGE on and one with TAGE off, and the
  // counters are then read back through TAGE-off predictions without
  // training. B1 is trained taken with TAGE on (bimodal to weakly taken and a
  // tagged entry allocated), then not taken with TAGE on, which must leave
  // its counter alone because it now has a provider. B2 is trained taken with
  // TAGE on, then twice not taken with TAGE off, which must move its counter
  // to strongly not taken although it has a provider.
  task automatic test_bimodal_rule();
    localparam longint unsigned Branch1 = Code + 64'h14;
    localparam longint unsigned Branch2 = Code + 64'h08;
    bp_meta_t  meta_on;
    bp_meta_t  meta_off;
    bp_train_t record;

    $display("test: bimodal training with and without a tagged provider");
    default_knobs();
    train_on = 1'b0;
    prog_clear();
    add_branch(Branch2, Code + 64'h40, 1, 0);
    add_branch(Branch1, Code, 1, 1);
    loop_exit_addr = Branch2;

    // Meta of predictions with TAGE on and off
    reset_and_start(Code, 1'b1);
    run(200);
    if (executed == 0) fail("no entry executed before the meta capture");
    meta_on = ftq[ptr_add(exec_ptr, PtrSpan - 1)].meta;
    cfg.tage_off = 1'b1;
    run(200);
    meta_off = ftq[ptr_add(exec_ptr, PtrSpan - 1)].meta;

    // Training on clean tables, before the first restart
    rst_ni = 1'b0;
    bp_restart_valid = 1'b0;
    bp_train_valid = 1'b0;
    bp_alloc_ready = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    model_reset();
    arch_pc = Code;
    rst_ni  = 1'b1;
    drive_cycle();
    run(SweepCycles + 8);

    record                   = '0;
    record.cf                = CF_BRANCH;
    record.mispredict        = 1'b1;
    record.pc                = vaddr_t'(Branch2 + 4);
    record.end_parcel        = parcel_t'(parcel_of(Branch1));
    record.mispredict_parcel = record.end_parcel;
    record.branch_mask       = '0;
    record.branch_mask[parcel_of(Branch1)] = 1'b1;
    record.meta              = meta_on;
    record.taken             = 1'b1;
    record.target            = vaddr_t'(Code);
    retire_q.push_back(record);
    record.taken             = 1'b0;
    record.target            = vaddr_t'(Branch1 + 4);
    retire_q.push_back(record);

    record.pc                = vaddr_t'(Code);
    record.end_parcel        = parcel_t'(parcel_of(Branch2));
    record.mispredict_parcel = record.end_parcel;
    record.branch_mask       = '0;
    record.branch_mask[parcel_of(Branch2)] = 1'b1;
    record.taken             = 1'b1;
    record.target            = vaddr_t'(Code + 64'h40);
    retire_q.push_back(record);
    record.meta              = meta_off;
    record.taken             = 1'b0;
    record.target            = vaddr_t'(Branch2 + 4);
    retire_q.push_back(record);
    retire_q.push_back(record);

    train_on = 1'b1;
    drive_cycle();
    run(100);
    expect_value("training records left", retire_q.size(), 0);
    // The hand-written records belong to no FTQ entry
    head = tail;

    // Read back through TAGE-off predictions
    train_on = 1'b0;
    request_restart(Code, '0, 1'b0, CF_NONE, 1'b0, 0);
    drive_cycle();
    clear_stats();
    run(600);
    expect_at_least("entries executed", executed, 100);
    expect_value("B1 mispredicts (weakly taken kept with a provider, TAGE on)",
                 mp_branch - mp_loop_exit, 0);
    expect_value("B2 mispredicts (strongly not taken, TAGE off)", mp_loop_exit, 0);
  endtask

  // A jump whose record sits at parcel 15 of the loop window, then a restart
  // at parcel 15 marked stale, as decode sends after a false hit on the first
  // half of a straddling instruction. The restarted entry must not take the
  // record, and a later restart at the window start must find it cleared.
  task automatic test_stale_start();
    localparam longint unsigned Jump = Code + 64'h1c;
    bp_ckpt_t ckpt;
    int       slot;
    int       waited;
    bit       provisional_taken;

    $display("test: restart at a stale start parcel");
    default_knobs();
    prog_clear();
    add_inst(Jump, CF_JUMP, Code, 1, 1);
    reset_and_start(Code, 1'b1);
    run(300);

    for (int pass = 0; pass < 2; pass++) begin
      // Drain the queue model
      ready_percent = 0;
      run(40);
      if ((exec_ptr != tail) || (restart_pending != 0)) fail("queue model not drained");

      ckpt       = '0;
      ckpt.ghist = arch_ghist;
      arch_pc    = (pass == 0) ? Jump + 2 : Code;
      slot       = tail;
      request_restart(arch_pc, ckpt, 1'b0, CF_NONE, 1'b0, 0);
      restart_next.stale_start = (pass == 0);
      ready_percent = 100;
      drive_cycle();
      run(1);
      provisional_taken = ftq[slot].window.taken;
      waited = 1;
      while (!ftq[slot].final_done && (waited < 20)) begin
        run(1);
        waited++;
      end
      if (!ftq[slot].final_done) fail("restarted entry never final");
      if (pass == 0) begin
        expect_value("stale restart predicted taken in BP0", int'(provisional_taken), 0);
        expect_value("stale restart predicted taken in BP2", int'(ftq[slot].window.taken), 0);
      end else begin
        expect_value("window start predicted taken from the cleared record",
                     int'(ftq[slot].window.taken), 0);
      end
      run(300);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  int    seed;
  string only;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("tb_bpu seed %0d", seed);
    end else begin
      $display("tb_bpu seed from the simulator");
    end
    if (!$value$plusargs("test=%s", only)) only = "all";
    errors           = 0;
    cycle            = 0;
    cfg              = '0;
    rst_ni           = 1'b0;
    bp_alloc_ready   = 1'b0;
    bp_alloc_ftq     = '0;
    bp_restart_valid = 1'b0;
    bp_restart       = '0;
    bp_train_valid   = 1'b0;
    bp_train         = '0;
    loop_exit_addr   = 0;

    if (only == "all" || only == "idle") test_idle_and_first_restart();
    if (only == "all" || only == "sweep") test_sweep_retire();
    if (only == "all" || only == "l0") test_l0_bubbles();
    if (only == "all" || only == "btb") test_btb_bubbles();
    if (only == "all" || only == "dr1") test_dr1();
    if (only == "all" || only == "loop") test_loop_learning();
    if (only == "all" || only == "ras") test_ras();
    if (only == "all" || only == "ind") test_indirect();
    if (only == "all" || only == "full") test_update_full();
    if (only == "all" || only == "reset") test_reset_mid_traffic();
    if (only == "all" || only == "bimodal") test_bimodal_rule();
    if (only == "all" || only == "random") test_random(6000);
    if (only == "all" || only == "stale") test_stale_start();

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_aligner.sv
// Random parcel streams through predecode and aligner
// ============================================================================

module tb_aligner;

  import flu_pkg::*;
  import flu_decode_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                   resp_valid;
  fetch_resp_t            resp;
  logic                   resp_ready;
  fetch_flush_t           flush;
  logic                   win_valid;
  pd_window_t             win;
  logic                   win_ready;
  ftq_ptr_t               info_ptr [FetchBufWindows];
  ftq_info_t              info [FetchBufWindows];
  logic [DecodeWidth-1:0] slot_valid;
  inst_slot_t             slot [DecodeWidth];
  logic                   slot_ready;
  logic                   carry_out_valid;
  ftq_ptr_t               carry_out_ftq;

  flu_predecode u_predecode (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .fetch_resp_valid_i (resp_valid),
    .fetch_resp_i       (resp),
    .fetch_resp_ready_o (resp_ready),
    .fetch_flush_i      (flush),
    .win_valid_o        (win_valid),
    .win_o              (win),
    .win_ready_i        (win_ready)
  );

  flu_aligner u_aligner (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .win_valid_i      (win_valid),
    .win_i            (win),
    .win_ready_o      (win_ready),
    .align_info_ptr_o (info_ptr),
    .align_info_i     (info),
    .slot_valid_o     (slot_valid),
    .slot_o           (slot),
    .slot_ready_i     (slot_ready),
    .carry_out_valid_o(carry_out_valid),
    .carry_out_ftq_o  (carry_out_ftq),
    .fetch_flush_i    (flush)
  );

  // --------------------------------------------------------------------------
  // Program memory
  // --------------------------------------------------------------------------

  // A linear stream of random 16- and 32-bit instructions fills the region.
  // Instruction starts are recorded so that branch targets land on them.
  localparam logic [47:0] RegionBase   = 48'h0000_4000_0000;
  localparam int          RegionBytes  = 65536;
  localparam int          RegionParcels = RegionBytes / 2;
  localparam int          PageBytes    = 4096;

  logic [15:0] memory   [RegionParcels];
  bit          is_start [RegionParcels];
  bit          page_bad [RegionBytes / PageBytes];
  int          start_list[$];
  int          rvc_percent;

  function automatic int parcel_index(logic [47:0] address);
    return int'((address - RegionBase) >> 1);
  endfunction

  function automatic bit inst_long(logic [47:0] address);
    return memory[parcel_index(address)][1:0] == 2'b11;
  endfunction

  function automatic bit bad_page(logic [47:0] address);
    return page_bad[int'((address - RegionBase) >> 12)];
  endfunction

  task automatic build_memory();
    int p;
    p = 0;
    start_list.delete();
    while (p < RegionParcels) begin
      bit long_inst;
      long_inst = ($urandom_range(99) >= rvc_percent) && (p + 1 < RegionParcels);
      is_start[p] = 1'b1;
      start_list.push_back(p);
      if (long_inst) begin
        memory[p]     = 16'($urandom) | 16'h0003;
        memory[p+1]   = 16'($urandom);
        is_start[p+1] = 1'b0;
        p += 2;
      end else begin
        memory[p] = 16'($urandom);
        if (memory[p][1:0] == 2'b11) memory[p][1:0] = 2'($urandom_range(2));
        p += 1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // FTQ model
  // --------------------------------------------------------------------------

  typedef struct {
    ftq_ptr_t    ptr;
    logic [42:0] window;
    int          start;
    int          end_parcel;
    bit          taken;
    logic [47:0] target;
    bit          carried;
    logic [47:0] first_pc;
    bit          is_final;
    bit          faulted;
  } entry_t;

  ftq_info_t   model [FtqDepth];
  entry_t      entries[$];
  fetch_resp_t resp_queue[$];
  inst_slot_t  expected[$];
  ftq_ptr_t    alloc_ptr;
  logic [47:0] gen_pc;
  bit          gen_carried;
  bit          gen_halted;

  int unsigned next_parcel_straddles = 0;
  bit          resp_in_queue;

  // Knobs of the current phase
  int taken_percent;
  int final_percent;
  int override_percent;
  int gap_percent;
  int ready_percent;
  int next_parcel_percent;
  int split_percent;

  always_comb begin
    for (int i = 0; i < FetchBufWindows; i++) begin
      if ($isunknown(info_ptr[i])) begin
        info[i] = '0;
      end else begin
        info[i] = model[info_ptr[i].idx];
      end
    end
  end

  function automatic logic [47:0] window_base(logic [42:0] window);
    return {window, 5'b0};
  endfunction

  int near_fault_percent;

  // Some targets sit just ahead of a faulting page so that sequential fetch
  // runs into it
  function automatic logic [47:0] random_target();
    int index;
    int page;
    if ($urandom_range(99) < near_fault_percent) begin
      page = $urandom_range(RegionBytes / PageBytes - 2);
      if (!page_bad[page] && page_bad[page+1]) begin
        do begin
          index = (page + 1) * (PageBytes / 2) - 1 - $urandom_range(40);
        end while (!is_start[index]);
        return RegionBase + 48'(2 * index);
      end
    end
    do begin
      index = start_list[$urandom_range(start_list.size() - 1)];
    end while (index > RegionParcels - 256 || bad_page(RegionBase + 48'(2 * index)));
    return RegionBase + 48'(2 * index);
  endfunction

  function automatic fetch_resp_t make_response(entry_t e, bit first);
    fetch_resp_t r;
    logic [47:0] base;
    r          = '0;
    r.ftq      = e.ptr;
    r.window   = e.window;
    r.start    = e.carried ? '0 : parcel_t'(e.start);
    r.redirect = first;
    base       = window_base(e.window);
    for (int i = 0; i < Parcels; i++) begin
      r.data[16*i+:16] = bad_page(base) ? 16'($urandom) : memory[parcel_index(base) + i];
    end
    r.fault = bad_page(base) ? FF_PAGE_FAULT : FF_NONE;
    if (!e.carried && e.start == Parcels - 1 && $urandom_range(99) < next_parcel_percent) begin
      r.next_valid  = 1'b1;
      r.next_parcel = bad_page(base + 32) ? 16'($urandom) : memory[parcel_index(base + 32)];
      r.next_fault  = bad_page(base + 32) ? FF_PAGE_FAULT : FF_NONE;
      if (inst_long(base + 30)) next_parcel_straddles++;
    end
    return r;
  endfunction

  // One new entry from the generator state
  task automatic generate_entry(bit first);
    entry_t      e;
    logic [47:0] base;
    logic [47:0] address;
    int          ends[$];
    int          splits[$];
    int          last_parcel;

    e.ptr      = alloc_ptr;
    e.carried  = gen_carried;
    e.window   = gen_carried ? 43'((gen_pc >> 5) + 1) : 43'(gen_pc >> 5);
    e.start    = gen_carried ? -1 : int'(gen_pc[4:1]);
    e.first_pc = gen_pc;
    e.is_final = 1'b0;
    base       = window_base(e.window);
    e.faulted  = bad_page(base);

    // Instruction ends inside the window, from the entry start, and first
    // halves of 32-bit instructions where a false hit can end the entry
    address = gen_pc;
    while (address < base + 32) begin
      int start_parcel;
      start_parcel = int'(signed'(address - base) >>> 1);
      last_parcel  = start_parcel + (inst_long(address) ? 1 : 0);
      if (inst_long(address) && start_parcel >= 0) splits.push_back(start_parcel);
      if (last_parcel <= Parcels - 1) ends.push_back(last_parcel);
      address += inst_long(address) ? 4 : 2;
    end

    if (splits.size() != 0 && !e.faulted && $urandom_range(99) < split_percent) begin
      e.end_parcel = splits[$urandom_range(splits.size() - 1)];
      e.taken      = 1'b1;
      e.target     = random_target();
    end else if (ends.size() != 0 && !e.faulted &&
        ($urandom_range(99) < taken_percent ||
         e.window >= 43'((RegionBase + 48'(RegionBytes)) >> 5) - 4)) begin
      e.end_parcel = ends[$urandom_range(ends.size() - 1)];
      e.taken      = 1'b1;
      e.target     = random_target();
    end else begin
      e.end_parcel = Parcels - 1;
      e.taken      = 1'b0;
      e.target     = base + 32;
    end

    entries.push_back(e);
    resp_queue.push_back(make_response(e, first));
    model[e.ptr.idx]                  = '0;
    model[e.ptr.idx].window           = e.window;
    model[e.ptr.idx].start            = e.carried ? '0 : offset_t'(e.start);
    model[e.ptr.idx].end_parcel       = parcel_t'(e.end_parcel);
    model[e.ptr.idx].taken            = e.taken;
    model[e.ptr.idx].target           = e.target;
    model[e.ptr.idx].final_end        = 1'b0;
    alloc_ptr                         = ftq_inc(alloc_ptr, 7'd1);
    model[alloc_ptr.idx].final_end    = 1'b0;

    advance_generator(e);
    if (e.faulted) gen_halted = 1'b1;
  endtask

  task automatic advance_generator(entry_t e);
    logic [47:0] base;
    logic [47:0] address;
    base = window_base(e.window);
    if (e.taken) begin
      gen_pc      = e.target;
      gen_carried = 1'b0;
    end else begin
      address = e.first_pc;
      while (address < base + 32) begin
        if (inst_long(address) && address == base + 30) break;
        address += inst_long(address) ? 4 : 2;
      end
      gen_pc      = address;
      gen_carried = (address == base + 30);
    end
  endtask

  // Instructions of a final entry, written from the stream
  task automatic expect_entry(entry_t e);
    logic [47:0] base;
    logic [47:0] address;
    int          last_parcel;
    inst_slot_t  s;
    base    = window_base(e.window);
    address = e.first_pc;
    while (1) begin
      bit long_inst;
      bit first_bad;
      bit second_bad;
      first_bad  = bad_page(address);
      long_inst  = first_bad ? 1'b0 : inst_long(address);
      second_bad = long_inst && bad_page(address + 2);
      last_parcel = int'(signed'(address - base) >>> 1) + (long_inst ? 1 : 0);
      if (!first_bad && long_inst && e.taken && last_parcel == e.end_parcel + 1) begin
        // False hit on a first half. The instruction, or at parcel 15 its
        // first half alone, ends the entry marked as split
        s             = '0;
        s.ftq         = e.ptr;
        s.offset      = offset_t'(e.end_parcel);
        s.pc          = address;
        s.rvc         = 1'b0;
        s.inst        = (e.end_parcel == Parcels - 1) ? {16'b0, memory[parcel_index(address)]} :
                        {memory[parcel_index(address) + 1], memory[parcel_index(address)]};
        s.entry_end   = 1'b1;
        s.pred_taken  = 1'b1;
        s.pred_target = e.target;
        s.end_split   = 1'b1;
        expected.push_back(s);
        break;
      end
      if (!first_bad && last_parcel > e.end_parcel) break;
      s             = '0;
      s.ftq         = e.ptr;
      s.offset      = offset_t'(int'(signed'(address - base) >>> 1));
      s.pc          = address;
      if (first_bad || second_bad) begin
        s.rvc             = !second_bad;
        s.fault           = FF_PAGE_FAULT;
        s.fault_next_page = second_bad;
        s.entry_end       = 1'b1;
        expected.push_back(s);
        break;
      end
      s.rvc         = !long_inst;
      s.inst        = long_inst ? {memory[parcel_index(address) + 1], memory[parcel_index(address)]}
                                : {16'b0, memory[parcel_index(address)]};
      s.entry_end   = (last_parcel >= e.end_parcel);
      s.pred_taken  = s.entry_end && e.taken;
      s.pred_target = e.target;
      expected.push_back(s);
      address += long_inst ? 4 : 2;
      if (s.entry_end) break;
    end
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned received = 0;
  int unsigned carried_seen = 0;
  int unsigned faults_seen = 0;
  int unsigned splits_seen = 0;
  int unsigned last_progress = 0;
  int unsigned cycle = 0;
  bit          flush_cycle;
  ftq_ptr_t    last_rx_ftq;
  bit          received_any;

  function automatic bit same_slot(inst_slot_t got, inst_slot_t want);
    if (want.fault != FF_NONE) begin
      return got.fault == want.fault && got.fault_next_page == want.fault_next_page &&
             got.ftq == want.ftq && got.offset == want.offset && got.pc == want.pc &&
             got.rvc == want.rvc && got.entry_end && !got.pred_taken;
    end
    return got == want;
  endfunction

  // Carry-out reports, each matched by the carried instruction that follows
  ftq_ptr_t carry_reports[$];

  function automatic bit take_report(ftq_ptr_t owner);
    foreach (carry_reports[i]) begin
      if (carry_reports[i] == owner) begin
        carry_reports.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The pointer holds the last report until the next one
  ftq_ptr_t last_carry_ftq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_carry_ftq <= '0;
    end else if (carry_out_valid) begin
      last_carry_ftq <= carry_out_ftq;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !carry_out_valid && (carry_out_ftq !== last_carry_ftq)) begin
      errors++;
      $error("cycle %0d: carry-out pointer %0d changed without a report, last report %0d", cycle,
             carry_out_ftq.idx, last_carry_ftq.idx);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && carry_out_valid) begin
      logic [47:0] last_parcel;
      last_parcel = window_base(model[carry_out_ftq.idx].window) + 48'd30;
      // A flush in this cycle may already have rewritten the entry
      if (!flush.valid && (model[carry_out_ftq.idx].taken ||
                           model[carry_out_ftq.idx].end_parcel != 4'd15 ||
                           !is_start[parcel_index(last_parcel)] || !inst_long(last_parcel))) begin
        errors++;
        $error("cycle %0d: carry-out report for entry %0d, which has no open first half", cycle,
               carry_out_ftq.idx);
      end
      carry_reports.push_back(carry_out_ftq);
      if (carry_reports.size() > 16) void'(carry_reports.pop_front());
    end
    if (rst_n && slot_ready && slot_valid[0] && !flush_cycle) begin
      for (int k = 0; k < DecodeWidth; k++) begin
        if (slot_valid[k]) begin
          if (expected.size() == 0) begin
            errors++;
            $error("cycle %0d: unexpected slot %0d %p", cycle, k, slot[k]);
          end else begin
            inst_slot_t want;
            want = expected.pop_front();
            if (!same_slot(slot[k], want)) begin
              errors++;
              $error("cycle %0d slot %0d: got %p, expected %p", cycle, k, slot[k], want);
            end
            last_rx_ftq = want.ftq;
            received_any = 1'b1;
            if (want.offset == offset_t'(-1)) begin
              carried_seen++;
              if (!take_report(ftq_inc(want.ftq, 7'h7f))) begin
                errors++;
                $error("cycle %0d: carried slot of entry %0d without a carry-out report", cycle,
                       want.ftq.idx);
              end
            end
            if (want.end_split) splits_seen++;
            if (want.fault != FF_NONE) faults_seen++;
            received++;
          end
        end
      end
      last_progress <= cycle;
    end
    if (errors > 20) $fatal(1, "too many errors");
    if (cycle - last_progress > 2000 && expected.size() != 0) begin
      $fatal(1, "cycle %0d: no progress with %0d expected slots", cycle, expected.size());
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic restart(bit use_flush);
    if (use_flush) begin
      flush       = '0;
      flush.valid = 1'b1;
      flush.all   = 1'b1;
    end
    // A redirect reuses the pointers after the last delivered entry, as the
    // FTQ does for a mispredict, half of the time
    if (received_any && ($urandom_range(1) != 0)) alloc_ptr = ftq_inc(last_rx_ftq, 7'd1);
    entries.delete();
    resp_queue.delete();
    expected.delete();
    received_any = 1'b0;
    for (int i = 0; i < FtqDepth; i++) model[i].final_end = 1'b0;
    gen_pc      = random_target();
    gen_carried = 1'b0;
    gen_halted  = 1'b0;
    resp_valid  = 1'b0;
    resp_in_queue = 1'b0;
  endtask

  int unsigned final_count;
  bit          resp_ready_seen;
  bit          have_stale;
  fetch_resp_t stale;

  always @(posedge clk) resp_ready_seen <= resp_valid && resp_ready;

  // Finalizes the oldest open entry, possibly with an override that ends it
  // earlier and drops every younger entry
  task automatic finalize_one();
    int     k;
    entry_t e;
    k = -1;
    foreach (entries[i]) begin
      if (!entries[i].is_final) begin
        k = i;
        break;
      end
    end
    if (k < 0) return;
    e = entries[k];

    if (!e.faulted && $urandom_range(99) < override_percent) begin
      logic [47:0] base;
      logic [47:0] address;
      int          ends[$];
      base    = window_base(e.window);
      address = e.first_pc;
      while (address < base + 32) begin
        int last_parcel;
        last_parcel = int'(signed'(address - base) >>> 1) + (inst_long(address) ? 1 : 0);
        if (last_parcel > e.end_parcel) break;
        ends.push_back(last_parcel);
        address += inst_long(address) ? 4 : 2;
      end
      if (ends.size() != 0) begin
        e.end_parcel = ends[$urandom_range(ends.size() - 1)];
        e.taken      = 1'b1;
        e.target     = random_target();
        entries[k]   = e;
        model[e.ptr.idx].end_parcel = parcel_t'(e.end_parcel);
        model[e.ptr.idx].taken      = 1'b1;
        model[e.ptr.idx].target     = e.target;

        // Younger entries and their unsent windows go away
        flush       = '0;
        flush.valid = 1'b1;
        flush.all   = 1'b0;
        flush.from  = ftq_inc(e.ptr, 7'd1);
        while (entries.size() > k + 1) begin
          entry_t dropped;
          dropped = entries.pop_back();
          model[dropped.ptr.idx].final_end = 1'b0;
        end
        while (resp_queue.size() != 0 && !ftq_older(resp_queue[$].ftq, flush.from)) begin
          void'(resp_queue.pop_back());
        end
        alloc_ptr   = flush.from;
        gen_halted  = 1'b0;
        advance_generator(e);
      end
    end

    entries[k].is_final = 1'b1;
    model[e.ptr.idx].final_end = 1'b1;
    expect_entry(entries[k]);
    final_count++;
  endtask

  int unsigned flush_percent_x10;

  task automatic run_phase(string name, int unsigned cycles_to_run, output int unsigned insts,
                           output int unsigned cycles_used);
    int unsigned start_cycle;
    int unsigned start_received;
    int unsigned fault_wait;
    start_cycle    = cycle;
    start_received = received;
    fault_wait     = 0;

    @(negedge clk);
    restart(1'b1);
    generate_entry(1'b1);
    @(negedge clk);
    flush = '0;

    while (cycle - start_cycle < cycles_to_run) begin
      @(negedge clk);
      flush       = '0;
      flush_cycle = 1'b0;

      // Accepted response leaves the queue
      if (resp_valid && resp_ready_seen && resp_in_queue) void'(resp_queue.pop_front());
      resp_valid = 1'b0;
      have_stale = (resp_queue.size() != 0);
      if (have_stale) stale = resp_queue[0];

      // Redirect from the back end
      if (flush_percent_x10 != 0 && $urandom_range(999) < flush_percent_x10) begin
        restart(1'b1);
        flush_cycle = 1'b1;
        generate_entry(1'b1);
      end else if (gen_halted && entries.size() != 0 && entries[$].is_final &&
                   expected.size() == 0) begin
        // Delivery stopped at a fault, so restart after a few cycles
        fault_wait++;
        if (fault_wait > 4) begin
          fault_wait = 0;
          restart(1'b1);
          flush_cycle = 1'b1;
          generate_entry(1'b1);
        end
      end else begin
        if ($urandom_range(99) < final_percent) begin
          finalize_one();
          if (flush.valid) flush_cycle = 1'b0;
        end
        while (!gen_halted && entries.size() < 12 && resp_queue.size() < 6) begin
          generate_entry(1'b0);
        end
      end

      // Drop entries older than the last delivered slot
      while (entries.size() > 1 && entries[0].is_final && received_any &&
             ftq_older(entries[0].ptr, last_rx_ftq)) begin
        void'(entries.pop_front());
      end

      // A response in a flush cycle is one from before the flush, which the
      // predecode must drop where the flush covers it
      resp_in_queue = 1'b0;
      if (flush.valid) begin
        if (have_stale && ($urandom_range(1) != 0)) begin
          resp_valid    = 1'b1;
          resp          = stale;
          resp_in_queue = (resp_queue.size() != 0) && (resp_queue[0].ftq == stale.ftq) &&
                          !flush.all && ftq_older(stale.ftq, flush.from);
        end
      end else if (resp_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
        resp_valid    = 1'b1;
        resp          = resp_queue[0];
        resp_in_queue = 1'b1;
      end
      slot_ready = ($urandom_range(99) < ready_percent);
    end

    // Drain
    while ((expected.size() != 0 || entries.size() != 0 && !entries[$].is_final) &&
           cycle - start_cycle < cycles_to_run + 5000) begin
      @(negedge clk);
      flush       = '0;
      flush_cycle = 1'b0;
      if (resp_valid && resp_ready_seen && resp_in_queue) void'(resp_queue.pop_front());
      resp_valid    = 1'b0;
      resp_in_queue = 1'b0;
      finalize_one();
      if (resp_queue.size() != 0 && !flush.valid) begin
        resp_valid    = 1'b1;
        resp          = resp_queue[0];
        resp_in_queue = 1'b1;
      end
      slot_ready = 1'b1;
    end
    insts       = received - start_received;
    cycles_used = cycle - start_cycle;
    if (expected.size() != 0) begin
      errors++;
      $error("%s: %0d expected slots never arrived", name, expected.size());
    end
    $display("%s: %0d instructions in %0d cycles, %0d carried, %0d faults", name, insts,
             cycles_used, carried_seen, faults_seen);
  endtask


  // --------------------------------------------------------------------------
  // Straddle after a redirect to the last parcel
  // --------------------------------------------------------------------------

  // The first window of a redirect to parcel 15 brings the next parcel, so
  // the straddling instruction leaves the aligner in the cycle after its
  // window, as any first instruction does, without the next window.
  task automatic latency_test(bit with_next_parcel);
    entry_t      first;
    entry_t      second;
    int          index;
    logic [47:0] address;
    int unsigned start_received;

    @(negedge clk);
    restart(1'b1);
    flush_cycle = 1'b1;
    @(negedge clk);
    flush       = '0;
    flush_cycle = 1'b0;
    slot_ready  = 1'b1;

    do begin
      index = start_list[$urandom_range(start_list.size() - 1)];
    end while (index % Parcels != Parcels - 1 || index > RegionParcels - 64 ||
               !inst_long(RegionBase + 48'(2 * index)) || bad_page(RegionBase + 48'(2 * index)) ||
               bad_page(RegionBase + 48'(2 * index + 2)));
    address = RegionBase + 48'(2 * index);

    gen_pc              = address;
    gen_carried         = 1'b0;
    next_parcel_percent = with_next_parcel ? 100 : 0;
    taken_percent       = 0;
    split_percent       = 0;
    generate_entry(1'b1);
    generate_entry(1'b0);
    first               = entries[0];
    second              = entries[1];
    entries[0].is_final = 1'b1;
    entries[1].is_final = 1'b1;
    model[first.ptr.idx].final_end  = 1'b1;
    model[second.ptr.idx].final_end = 1'b1;
    expect_entry(first);
    if (expected.size() != 0) begin
      errors++;
      $error("latency test: first entry holds an instruction");
    end
    expect_entry(second);
    if (expected[0].offset != offset_t'(-1) || expected[0].pc != address) begin
      errors++;
      $error("latency test: second entry does not start with the straddle");
    end
    start_received = received;

    // Only the first window is sent
    resp_valid = 1'b1;
    resp       = resp_queue[0];
    @(posedge clk);
    if (!resp_ready) begin
      errors++;
      $error("latency test: window not taken");
    end
    @(negedge clk);
    resp_valid = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (with_next_parcel && slot_valid[0] !== 1'b1) begin
      errors++;
      $error("latency test: straddling instruction late after a redirect to parcel 15");
    end
    if (!with_next_parcel && slot_valid[0] !== 1'b0) begin
      errors++;
      $error("latency test: straddle steered without its second half");
    end
    if (!with_next_parcel) begin
      // The second window completes it one cycle later
      resp_valid = 1'b1;
      resp       = resp_queue[1];
      @(negedge clk);
      resp_valid = 1'b0;
      @(negedge clk);
    end
    for (int wait_cycles = 0; wait_cycles < 10 && expected.size() != 0; wait_cycles++) begin
      @(negedge clk);
    end
    if (received == start_received) begin
      errors++;
      $error("latency test: straddling instruction not delivered");
    end
    if (!with_next_parcel && expected.size() != 0) begin
      errors++;
      $error("latency test: %0d slots of the second entry missing", expected.size());
    end
    $display("straddle after redirect, next parcel %0d: checked", with_next_parcel);
    restart(1'b1);
    flush_cycle = 1'b1;
    @(negedge clk);
    flush       = '0;
    flush_cycle = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Throughput
  // --------------------------------------------------------------------------

  int unsigned tp_first;
  int unsigned tp_last;
  int unsigned tp_count;
  bit          tp_armed;

  always @(posedge clk) begin
    if (tp_armed && slot_ready && slot_valid[0]) begin
      if (tp_count == 0) tp_first <= cycle;
      tp_last  <= cycle;
      tp_count <= tp_count + $countones(slot_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    int unsigned insts;
    int unsigned cycles_used;
    real         rate;
    int unsigned seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    resp_valid  = 1'b0;
    resp        = '0;
    flush       = '0;
    slot_ready  = 1'b0;
    flush_cycle = 1'b0;
    alloc_ptr   = '0;
    tp_armed    = 1'b0;
    tp_count    = 0;
    final_count = 0;
    for (int i = 0; i < FtqDepth; i++) model[i] = '0;
    foreach (page_bad[i]) page_bad[i] = 1'b0;
    near_fault_percent = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Straight-line mixed-length code, every stage ready
    rvc_percent         = 50;
    build_memory();
    taken_percent       = 0;
    final_percent       = 100;
    override_percent    = 0;
    gap_percent         = 0;
    ready_percent       = 100;
    next_parcel_percent = 0;
    split_percent       = 0;
    flush_percent_x10   = 0;
    tp_armed            = 1'b1;
    run_phase("straight-line", 3000, insts, cycles_used);
    tp_armed = 1'b0;
    rate = real'(tp_count) / real'(tp_last - tp_first + 1);
    $display("aligner throughput: %0d instructions in %0d cycles = %0.2f per cycle", tp_count,
             tp_last - tp_first + 1, rate);
    if (rate < 4.5) begin
      errors++;
      $error("throughput %0.2f below the 4.5 instructions per cycle target", rate);
    end

    // Branches, late finals, overrides, gaps and backpressure
    rvc_percent         = 40 + $urandom_range(20);
    build_memory();
    taken_percent       = 15;
    final_percent       = 60;
    override_percent    = 10;
    gap_percent         = 20;
    ready_percent       = 70;
    next_parcel_percent = 50;
    split_percent       = 5;
    flush_percent_x10   = 2;
    run_phase("branches", 20000, insts, cycles_used);

    // Short entries, with a taken branch in nearly every window
    taken_percent       = 70;
    override_percent    = 20;
    run_phase("short entries", 10000, insts, cycles_used);

    latency_test(1'b1);
    latency_test(1'b0);

    // Faulting pages
    foreach (page_bad[i]) page_bad[i] = ($urandom_range(99) < 25);
    page_bad[0]         = 1'b0;
    page_bad[5]         = 1'b1;
    page_bad[11]        = 1'b1;
    taken_percent       = 5;
    split_percent       = 5;
    next_parcel_percent = 50;
    override_percent    = 5;
    flush_percent_x10   = 1;
    near_fault_percent  = 30;
    run_phase("faults", 20000, insts, cycles_used);

    $display("aligner received %0d slots, %0d carried, %0d faults, %0d split ends, %0d errors",
             received, carried_seen, faults_seen, splits_seen, errors);
    $display("windows sent with a next parcel under a straddle: %0d", next_parcel_straddles);
    if (errors == 0 && carried_seen != 0 && faults_seen != 0 && splits_seen != 0 &&
        next_parcel_straddles != 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

// ============================================================================
// tb_uc_merge.sv
// Merge testbench with an entry-stream model
// ============================================================================

module tb_uc_merge;

  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomCycles = 40000;
  localparam int Watchdog = 200;
  localparam int EntrySlots = 2 * FtqDepth;
  localparam int MaxEntryUops = 14;

  localparam offset_t CarriedStart = '1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  path_mode_e                         mode;
  ftq_ptr_t                           uc_base;
  ftq_ptr_t                           legacy_base;
  logic                               flush_all;
  logic                               legacy_flush;
  logic                               restore_valid;
  vstate_t                            restore_vstate;
  logic           [ DeliverWidth-1:0] seq_valid;
  uq_uop_t                            seq_uop           [ DeliverWidth];
  logic                               seq_ready;
  logic                               dlv_valid;
  uc_beat_t                           dlv;
  logic                               dlv_ready;
  logic           [ DeliverWidth-1:0] out_valid;
  uq_uop_t                            out_uop           [ DeliverWidth];
  logic                               out_ready;
  logic                               trim_cut;
  logic                               trim_carry_clear;
  vstate_t                            trim_vstate;
  ftq_ptr_t                           trim_ftq;
  logic                               record_valid;
  uc_record_t                         record;
  vstate_t                            merge_vstate;
  logic                               merge_carry;
  logic                               return_valid;
  logic                               carry_in;
  vset_tag_t                          return_tag;
  vtype_t                             return_vtype;
  logic                               tag_use_valid;
  sp_delta_t                          out_rel           [ DeliverWidth];
  logic           [ DeliverWidth-1:0] out_abs;
  logic           [ DeliverWidth-1:0] out_reset;
  uc_beat_entry_t                     out_entry         [ DeliverWidth];
  logic           [ DeliverWidth-1:0] out_end;
  sp_delta_t                          out_net           [UcBeatEntries];
  logic           [UcBeatEntries-1:0] out_net_abs;
  vset_tag_t                          tag_use_tag;
  ftq_ptr_t                           tag_use_ftq;
  logic                               pass_valid;
  ftq_ptr_t                           pass_next;
  logic                               fail_valid;
  ftq_ptr_t                           fail_ftq;
  logic                               fail_carried;
  logic                               legacy_last_valid;
  ftq_ptr_t                           legacy_last_ftq;
  parcel_t                            legacy_last_end;
  logic                               fill_take;
  vstate_t                            fill_vstate;

  flu_uc_merge u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mode_i             (mode),
      .uc_base_i          (uc_base),
      .legacy_base_i      (legacy_base),
      .flush_all_i        (flush_all),
      .legacy_flush_i     (legacy_flush),
      .seq_hold_i         (1'b0),
      .restore_valid_i    (restore_valid),
      .restore_vstate_i   (restore_vstate),
      .carry_in_i         (carry_in),
      .uc_source_i        (mode != PATH_LEGACY),
      .return_valid_i     (return_valid),
      .return_tag_i       (return_tag),
      .return_vtype_i     (return_vtype),
      .seq_valid_i        (seq_valid),
      .seq_i              (seq_uop),
      .seq_ready_o        (seq_ready),
      .dlv_valid_i        (dlv_valid),
      .dlv_i              (dlv),
      .dlv_ready_o        (dlv_ready),
      .out_valid_o        (out_valid),
      .out_o              (out_uop),
      .out_ready_i        (out_ready),
      .out_rel_o          (out_rel),
      .out_abs_o          (out_abs),
      .out_reset_o        (out_reset),
      .out_entry_o        (out_entry),
      .out_end_o          (out_end),
      .out_net_o          (out_net),
      .out_net_abs_o      (out_net_abs),
      .trim_cut_i         (trim_cut),
      .trim_carry_clear_i (trim_carry_clear),
      .trim_vstate_i      (trim_vstate),
      .trim_ftq_i         (trim_ftq),
      .record_valid_o     (record_valid),
      .record_o           (record),
      .vstate_o           (merge_vstate),
      .carry_o            (merge_carry),
      .pass_valid_o       (pass_valid),
      .pass_next_o        (pass_next),
      .fail_valid_o       (fail_valid),
      .fail_ftq_o         (fail_ftq),
      .fail_carried_o     (fail_carried),
      .legacy_last_valid_o(legacy_last_valid),
      .legacy_last_ftq_o  (legacy_last_ftq),
      .legacy_last_end_o  (legacy_last_end),
      .fill_take_o        (fill_take),
      .fill_vstate_o      (fill_vstate),
      .tag_use_valid_o    (tag_use_valid),
      .tag_use_tag_o      (tag_use_tag),
      .tag_use_ftq_o      (tag_use_ftq)
  );

  int    cycle;
  int    errors;
  string case_name;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $error("cycle %0d, case %s: %s", cycle, case_name, what);
  endtask

  // --------------------------------------------------------------------------
  // Handshake assertions
  // --------------------------------------------------------------------------

  OutContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((out_valid + DeliverWidth'(1)) & out_valid) == '0)
  else $error("output slots not contiguous");

  LegacyHeldWhileBoth_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mode == PATH_BOTH) |-> !seq_ready)
  else $error("legacy uops taken while both paths run");

  BeatHeldStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dlv_valid && !dlv_ready && !flush_all && !beat_withdrawn) |=>
                   (dlv_valid && $stable(
      dlv
  )))
  else $error("testbench changed a beat that was not taken");

  OutcomeWithBeat_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pass_valid || fail_valid) |-> (dlv_valid && dlv_ready && (mode != PATH_LEGACY)))
  else $error("pass or failure without a beat taken");

  FillWithGroup_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_take |-> ((seq_valid != '0) && seq_ready && (mode == PATH_LEGACY)))
  else $error("fill take without a legacy group taken");

  // --------------------------------------------------------------------------
  // vtype rules of doc/sequencer.rst
  // --------------------------------------------------------------------------

  function automatic logic is_setter(uop_t u);
    return (u.cls == CLS_VSET) && ((u.op == OP_VSETVLI) || (u.op == OP_VSETIVLI));
  endfunction

  function automatic vtype_t setter_vtype(uop_t u);
    logic   [10:0] zimm;
    vtype_t        result;
    logic          illegal;
    zimm = (u.op == OP_VSETVLI) ? u.imm[10:0] : {1'b0, u.imm[9:0]};
    illegal = (zimm[10:8] != 3'b000) || (zimm[5:3] > 3'd3) ||
        (zimm[2:0] == 3'b100);
    case (zimm[2:0])
      3'b101:  illegal = illegal || (zimm[5:3] > 3'd0);
      3'b110:  illegal = illegal || (zimm[5:3] > 3'd1);
      3'b111:  illegal = illegal || (zimm[5:3] > 3'd2);
      default: ;
    endcase
    result = '0;
    if (illegal) begin
      result.vill = 1'b1;
    end else begin
      result.vlmul = zimm[2:0];
      result.vsew  = zimm[5:3];
      result.vta   = zimm[6];
      result.vma   = zimm[7];
    end
    return result;
  endfunction

  // The tag of a known state carries no meaning
  function automatic logic same_vstate(vstate_t a, vstate_t b);
    if (a.unknown != b.unknown) return 1'b0;
    if (a.unknown) return a.tag == b.tag;
    return a.vtype == b.vtype;
  endfunction

  function automatic int end_of(uop_t u);
    int last;
    if (u.fuse != FUSE_NONE) begin
      last = int'(u.offset2) + int'(u.len32_2);
    end else begin
      last = int'(u.offset) + int'(u.len32);
    end
    return (last < 0) ? 0 : last;
  endfunction

  // --------------------------------------------------------------------------
  // Program of entries
  // --------------------------------------------------------------------------

  // Entries are numbered in program order from the last flush. Each holds
  // its uops and its cached record.
  uop_t       entry_uops         [EntrySlots] [MaxEntryUops];
  int         entry_count        [EntrySlots];
  uc_record_t entry_record       [EntrySlots];
  int         entries_made;
  int         entry_base;
  vstate_t    program_vstate;
  logic       program_carry;
  logic       force_start_zero;
  int         fail_percent = 8;
  int         carry_percent = 10;

  function automatic ftq_ptr_t ftq_of(int entry);
    return ftq_ptr_t'(entry);
  endfunction

  function automatic int slot_of(int entry);
    return entry % EntrySlots;
  endfunction

  function automatic uop_t random_uop(int parcel, logic len32);
    uop_t u;
    int   kind;
    u           = '0;
    u.cls       = CLS_ALU;
    u.op        = OP_ADD;
    u.offset    = offset_t'(parcel);
    u.len32     = len32;
    u.imm       = $urandom;
    u.crack_cnt = 1;
    u.last      = 1'b1;
    u.dst       = '{rclass: RC_INT, idx: RegIdxWidth'($urandom_range(1, 31))};
    kind        = $urandom_range(0, 9);
    if (kind == 0) begin
      u.cls = CLS_VSET;
      u.op  = ($urandom_range(0, 1) == 1) ? OP_VSETVLI : OP_VSETIVLI;
      u.imm = $urandom_range(0, 9) == 0 ? $urandom : 32'($urandom_range(0, 255));
    end else if (kind < 3) begin
      u.cls = CLS_VALU;
      u.op  = OpWidth'($urandom_range(0, 40));
    end else if (kind == 3) begin
      u.cls = CLS_BRANCH;
      u.cf  = CF_BRANCH;
    end else if (kind == 4) begin
      u.cls = CLS_LOAD;
    end
    return u;
  endfunction

  // One new entry in program order. Its record passes the check unless a
  // fault is planted: a miss, a wrong entry vtype or a wrong start.
  task automatic make_entry();
    int         slot;
    int         parcel;
    int         count;
    uc_record_t r;
    logic       vec;
    vstate_t    state;
    slot   = slot_of(entries_made);
    count  = ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, MaxEntryUops);
    parcel = program_carry && !force_start_zero ? 1 : 0;
    vec    = 1'b0;
    state  = program_vstate;
    r      = '0;
    for (int index = 0; index < count; index++) begin
      logic len32;
      uop_t u;
      if (parcel >= Parcels) begin
        count = index;
        break;
      end
      len32 = (parcel < Parcels - 1) && ($urandom_range(0, 1) == 1);
      u     = random_uop(parcel, len32);
      if ((index + 1 < count) && ($urandom_range(0, 7) == 0)) begin
        u.last                  = 1'b0;
        u.crack_cnt             = 2;
        entry_uops[slot][index] = u;
        u.crack_idx             = 1;
        u.last                  = 1'b1;
        index++;
      end
      if (uc_is_vec(u)) vec = 1'b1;
      if (is_setter(u)) begin
        state.unknown = 1'b0;
        state.vtype   = setter_vtype(u);
      end
      entry_uops[slot][index] = u;
      r.iend_mask[parcel+int'(len32)] = 1'b1;
      r.end_parcel = parcel_t'(parcel + int'(len32));
      parcel = parcel + 1 + int'(len32);
    end
    if (count == 0) r.end_parcel = parcel_t'(Parcels - 1);
    r.ftq         = ftq_of(entries_made);
    r.hit         = 1'b1;
    r.start       = (program_carry && !force_start_zero) ? CarriedStart : offset_t'(0);
    r.vec         = vec;
    r.entry_vtype = program_vstate.vtype;
    r.exit_vtype  = state.vtype;
    r.carry_out   = (count == 0) || ($urandom_range(0, 99) < carry_percent);
    r.cf_mask     = parcel_mask_t'($urandom);
    r.sp_net      = sp_delta_t'($urandom);
    r.sp_net_abs  = 1'($urandom);
    r.jump_mask   = parcel_mask_t'($urandom);
    if ($urandom_range(0, 99) < fail_percent) begin
      case ($urandom_range(
          0, 2
      ))
        0: r.hit = 1'b0;
        1: r.start = (r.start == CarriedStart) ? offset_t'(0) : CarriedStart;
        default: begin
          r.vec              = 1'b1;
          r.entry_vtype.vill = !r.entry_vtype.vill;
        end
      endcase
    end
    entry_count[slot]  = count;
    entry_record[slot] = r;
    program_vstate     = state;
    program_carry      = r.carry_out;
    force_start_zero   = 1'b0;
    entries_made++;
  endtask

  function automatic int entry_at(int entry);
    return entry_count[slot_of(entry)];
  endfunction

  // --------------------------------------------------------------------------
  // Merge model
  // --------------------------------------------------------------------------

  // State from doc/uop_cache.rst, section 9: the tracked vtype after the last
  // uop passed, the carry state of the last entry passed and whether beat
  // entry 0 continues an entry checked in an earlier beat
  vstate_t   m_vstate;
  logic      m_vstate_known;

  // Returns kept for a restored unknown state (doc/interface.rst, section
  // 4.6). A tag's return is dropped when a new vsetvl with that tag leaves
  // the sequencer.
  logic      m_kept_valid [8];
  vtype_t    m_kept       [8];

  function automatic vstate_t kept_resolve(vstate_t state);
    vstate_t resolved;
    resolved = state;
    if (state.unknown && m_kept_valid[state.tag]) begin
      resolved.unknown = 1'b0;
      resolved.vtype   = m_kept[state.tag];
    end
    return resolved;
  endfunction
  logic      m_carry;
  logic      m_cont;
  logic      m_last_valid;
  ftq_ptr_t  m_last_ftq;
  int        m_last_end;
  logic      m_record_shown;
  logic      m_record_ended;
  logic      m_use_valid;
  vset_tag_t m_use_tag;
  ftq_ptr_t  m_use_ftq;
  int        uses_seen;
  int        carry_handovers;

  typedef struct {
    logic [DeliverWidth-1:0] keep;
    vstate_t                 after[DeliverWidth];
    logic                    failed;
    int                      fail_entry;
    logic                    fail_carried;
    int                      passed_ended;
    int                      passed_shown;
    logic                    carry_out_valid;
    logic                    carry_out;
    logic                    continues;
    vstate_t                 last_vstate;
    logic                    any_kept;
  } beat_result_t;

  function automatic beat_result_t check_beat(uc_beat_t beat);
    beat_result_t result;
    vstate_t      running;
    logic         carry_in;
    result              = '{default: '0};
    result.fail_entry   = -1;
    result.passed_ended = -1;
    result.passed_shown = -1;
    running             = m_vstate;
    carry_in            = m_carry;
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      uc_record_t r;
      logic       bad;
      if (!beat.entry_valid[entry]) break;
      r   = beat.records[entry];
      bad = !r.hit;
      if ((mode == PATH_BOTH) && (r.ftq != trim_ftq) && r.jump_mask[Parcels-1]) bad = 1'b1;
      if (!((entry == 0) && m_cont)) begin
        if (r.vec && (running.unknown || (running.vtype != r.entry_vtype))) bad = 1'b1;
        if ((r.start == CarriedStart) != carry_in) bad = 1'b1;
      end
      if (bad) begin
        result.failed       = 1'b1;
        result.fail_entry   = entry;
        result.fail_carried = carry_in;
        break;
      end
      result.passed_shown = entry;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (beat.valid[slot] && (int'(beat.entry[slot]) == entry)) begin
          if (is_setter(beat.uops[slot])) begin
            running.unknown = 1'b0;
            running.vtype   = setter_vtype(beat.uops[slot]);
          end
          result.keep[slot]  = 1'b1;
          result.after[slot] = running;
          result.any_kept    = 1'b1;
          result.last_vstate = running;
        end
      end
      if (beat.record_valid[entry]) begin
        result.passed_ended    = entry;
        result.carry_out_valid = 1'b1;
        result.carry_out       = r.carry_out;
      end else begin
        result.continues = 1'b1;
      end
      carry_in = r.carry_out;
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Expected stream
  // --------------------------------------------------------------------------

  // Every uop of the program must leave exactly once and in order, through
  // the uop cache for entries that pass and the legacy path otherwise
  int next_entry;
  int next_uop;
  int delivered_uc;
  int delivered_legacy;
  int failures_seen;
  int passes_seen;
  int last_progress;

  task automatic expect_uop(uq_uop_t seen, logic from_cache);
    uop_t want;
    while ((next_entry < entries_made) && (next_uop >= entry_at(
        next_entry
    ))) begin
      next_entry++;
      next_uop = 0;
    end
    if (next_entry >= entries_made) begin
      fail("uop beyond the program");
      return;
    end
    want = entry_uops[slot_of(next_entry)][next_uop];
    if (seen.uop != want) begin
      fail($sformatf("uop %0d of entry %0d differs", next_uop, next_entry));
    end
    if (seen.ftq != ftq_of(next_entry)) begin
      fail($sformatf("uop of entry %0d carries FTQ pointer %0d", next_entry, seen.ftq));
    end
    if (seen.from_uop_cache != from_cache) fail("wrong source flag");
    next_uop++;
    last_progress = cycle;
    if (from_cache) delivered_uc++;
    else delivered_legacy++;
  endtask

  // --------------------------------------------------------------------------
  // Per-cycle check
  // --------------------------------------------------------------------------

  logic beat_withdrawn;
  logic beat_fired;
  logic beat_failed;
  int   beat_fail_entry;
  logic group_fired;

  task automatic check_cycle();
    beat_result_t result;
    logic         uc_mode;
    uc_mode     = (mode != PATH_LEGACY);
    beat_fired  = 1'b0;
    group_fired = 1'b0;
    beat_failed = 1'b0;

    // Registered outputs
    if (merge_carry != m_carry) fail($sformatf("carry %0d, expected %0d", merge_carry, m_carry));
    if (tag_use_valid != m_use_valid) begin
      fail($sformatf("tag use %0d, expected %0d", tag_use_valid, m_use_valid));
    end else if (m_use_valid && ((tag_use_tag != m_use_tag) || (tag_use_ftq != m_use_ftq))) begin
      fail($sformatf(
           "tag use %0d at %0d, expected %0d at %0d", tag_use_tag, tag_use_ftq, m_use_tag, m_use_ftq
           ));
    end
    if (m_vstate_known && !same_vstate(merge_vstate, m_vstate)) begin
      fail($sformatf("vstate_o %h, expected %h", merge_vstate, m_vstate));
    end
    if (m_vstate_known && !same_vstate(fill_vstate, m_vstate)) fail("fill vstate differs");
    if (legacy_last_valid != m_last_valid) begin
      fail($sformatf("legacy last valid %0d, expected %0d", legacy_last_valid, m_last_valid));
    end else if (m_last_valid && ((legacy_last_ftq != m_last_ftq) ||
                                  (int'(legacy_last_end) != m_last_end))) begin
      fail("legacy last uop differs");
    end
    if (record_valid && (record != entry_record[slot_of(target_entry)])) begin
      fail("record of the restart target differs");
    end
    if (record_valid && !m_record_shown) fail("target record before the target was shown");
    if (!record_valid && m_record_ended && (mode == PATH_BOTH)) fail("target record missing");

    // The stack fields of the beat pass to the tracker unchanged
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if ((out_rel[slot] != dlv.sp_rel[slot]) || (out_entry[slot] != dlv.entry[slot])) begin
        fail($sformatf("slot %0d stack delta or entry not passed", slot));
      end
    end
    if ((out_abs != dlv.sp_abs) || (out_reset != dlv.sp_reset) || (out_end != dlv.entry_end)) begin
      fail("stack flags not passed");
    end
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      if ((out_net[entry] != dlv.records[entry].sp_net) ||
          (out_net_abs[entry] != dlv.records[entry].sp_net_abs)) begin
        fail($sformatf("net stack delta of entry %0d not passed", entry));
      end
    end

    if (uc_mode) begin
      result = check_beat(dlv);
      if (!dlv_valid) result.keep = '0;
      if (out_valid != result.keep) begin
        fail($sformatf("out_valid %b, expected %b", out_valid, result.keep));
      end
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (out_valid[slot] && result.keep[slot]) begin
          if (out_uop[slot].uop != dlv.uops[slot]) fail($sformatf("slot %0d uop differs", slot));
          if (out_uop[slot].ftq != dlv.records[dlv.entry[slot]].ftq) begin
            fail($sformatf("slot %0d FTQ pointer differs", slot));
          end
          if (m_vstate_known && !same_vstate(out_uop[slot].vstate, result.after[slot])) begin
            fail($sformatf(
                 "slot %0d vstate %h, expected %h", slot, out_uop[slot].vstate, result.after[slot]
                 ));
          end
          if (!out_uop[slot].from_uop_cache || out_uop[slot].from_rom ||
              (out_uop[slot].sp_delta != '0)) begin
            fail($sformatf("slot %0d flags differ", slot));
          end
        end
      end
      if (dlv_valid && out_ready && !dlv_ready) fail("beat held with the tracker ready");
      if (dlv_valid && dlv_ready && result.any_kept && !out_ready) begin
        fail("beat taken while the tracker holds");
      end
      beat_fired = dlv_valid && dlv_ready && !flush_all;
      if (fail_valid != (beat_fired && result.failed)) begin
        fail($sformatf("fail_valid %0d, expected %0d", fail_valid, beat_fired && result.failed));
      end else if (fail_valid && (fail_ftq != dlv.records[result.fail_entry].ftq)) begin
        fail("failed FTQ pointer differs");
      end else if (fail_valid && (fail_carried != result.fail_carried)) begin
        fail($sformatf("carry before the failed entry %0d, expected %0d", fail_carried,
                       result.fail_carried));
      end

      // A pass covers the entries that ended in the beat and at most those
      // checked in it
      if (beat_fired && (result.passed_ended >= 0) && !pass_valid) fail("pass missing");
      if (pass_valid && beat_fired) begin
        int low;
        int high;
        low  = (result.passed_ended >= 0) ? result.passed_ended + 1 : 0;
        high = (result.passed_shown >= 0) ? result.passed_shown + 1 : 0;
        if ((ftq_distance(
                uc_base, pass_next
            ) < ftq_count_t'(low)) || (ftq_distance(
                uc_base, pass_next
            ) > ftq_count_t'(high))) begin
          fail($sformatf(
               "pass_next %0d outside %0d to %0d after base %0d", pass_next, low, high, uc_base));
        end
      end
      if (beat_fired) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (result.keep[slot]) expect_uop(out_uop[slot], 1'b1);
        end
        beat_failed     = result.failed;
        beat_fail_entry = result.fail_entry;
        if (result.failed) failures_seen++;
        if (result.passed_ended >= 0) passes_seen++;
      end
    end else begin
      if (out_valid != seq_valid) fail("legacy group changed");
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (seq_valid[slot] && (out_uop[slot] != seq_uop[slot])) begin
          fail($sformatf("legacy slot %0d changed", slot));
        end
      end
      if ((seq_valid != '0) && out_ready && !seq_ready) fail("legacy group held with room");
      if ((seq_valid != '0) && seq_ready && !out_ready) fail("legacy group taken without room");
      if (pass_valid || fail_valid) fail("outcome on the legacy path");
      group_fired = (seq_valid != '0) && seq_ready && !flush_all;
      if (group_fired) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (seq_valid[slot]) expect_uop(seq_uop[slot], 1'b0);
        end
      end
    end
    if (fill_take != group_fired)
      fail($sformatf("fill take %0d, expected %0d", fill_take, group_fired));

    // Model state after the edge. A kept uop with an unknown vtype reports
    // its tag and the entry of the youngest such uop.
    m_use_valid = 1'b0;
    if (beat_fired && m_vstate_known) begin
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (result.keep[slot] && result.after[slot].unknown) begin
          m_use_valid = 1'b1;
          m_use_tag   = m_vstate.tag;
          m_use_ftq   = dlv.records[dlv.entry[slot]].ftq;
        end
      end
      if (m_use_valid) uses_seen++;
    end
    if (beat_fired) begin
      if (result.any_kept) m_vstate = result.last_vstate;
      if (result.carry_out_valid) m_carry = result.carry_out;
      m_cont = !result.failed && result.continues;
      if (mode == PATH_BOTH) begin
        for (int entry = 0; entry < UcBeatEntries; entry++) begin
          if (dlv.entry_valid[entry] && (dlv.records[entry].ftq == trim_ftq)) begin
            m_record_shown = 1'b1;
            if (dlv.record_valid[entry]) m_record_ended = 1'b1;
          end
        end
      end
    end
    if (trim_carry_clear) m_carry = 1'b0;
    if (carry_in) m_carry = 1'b1;
    if (group_fired) begin
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (seq_valid[slot]) begin
          m_vstate       = seq_uop[slot].vstate;
          m_vstate_known = 1'b1;
          m_last_valid   = seq_uop[slot].uop.last && (seq_uop[slot].uop.cls != CLS_FAULT);
          m_last_ftq     = seq_uop[slot].ftq;
          m_last_end     = end_of(seq_uop[slot].uop);
        end
      end
      m_carry = 1'b0;
      m_cont  = 1'b0;
    end
    if (trim_cut) begin
      m_vstate       = kept_resolve(trim_vstate);
      m_vstate_known = 1'b1;
      m_carry        = 1'b0;
      m_cont         = 1'b0;
    end
    if (restore_valid) begin
      m_vstate       = kept_resolve(restore_vstate);
      m_vstate_known = 1'b1;
    end
    if (return_valid && m_vstate.unknown && (m_vstate.tag == return_tag)) begin
      m_vstate.unknown = 1'b0;
      m_vstate.vtype   = return_vtype;
    end
    if ((seq_valid != '0) && seq_ready && !flush_all) begin
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (seq_valid[slot] && (seq_uop[slot].uop.cls == CLS_VSET) &&
            (seq_uop[slot].uop.op == OP_VSETVL)) begin
          m_kept_valid[seq_uop[slot].vstate.tag] = 1'b0;
        end
      end
    end
    if (return_valid) begin
      m_kept_valid[return_tag] = 1'b1;
      m_kept[return_tag]       = return_vtype;
    end
    if (flush_all) begin
      m_carry = 1'b0;
      m_cont  = 1'b0;
    end
    if (flush_all || legacy_flush) m_last_valid = 1'b0;
    if (flush_all || (mode != PATH_BOTH)) begin
      m_record_shown = 1'b0;
      m_record_ended = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------

  // Beats follow doc/uop_cache.rst, section 4.3, from the oldest entry not
  // yet delivered. The packer takes a random number of uops and entries.
  int uc_entry;
  int uc_uop;
  int uc_limit;

  function automatic uc_beat_t pack_beat(int slot_limit, int entry_limit);
    uc_beat_t beat;
    int       slots;
    int       entry;
    int       first;
    beat  = '0;
    slots = 0;
    entry = uc_entry;
    first = uc_uop;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      beat.sp_rel[slot] = sp_delta_t'($urandom);
    end
    beat.sp_abs   = DeliverWidth'($urandom);
    beat.sp_reset = DeliverWidth'($urandom);
    for (int index = 0; index < entry_limit; index++) begin
      int left;
      if (entry >= uc_limit) break;
      left = entry_at(entry) - first;
      if ((left > 0) && (slots == slot_limit)) break;
      beat.entry_valid[index] = 1'b1;
      beat.records[index]     = entry_record[slot_of(entry)];
      while ((left > 0) && (slots < slot_limit)) begin
        beat.valid[slots] = 1'b1;
        beat.uops[slots]  = entry_uops[slot_of(entry)][first];
        beat.entry[slots] = uc_beat_entry_t'(index);
        slots++;
        first++;
        left--;
      end
      if (left > 0) break;
      beat.record_valid[index] = 1'b1;
      if (slots > 0 && beat.entry[slots-1] == uc_beat_entry_t'(index) && entry_at(entry) > 0) begin
        beat.entry_end[slots-1] = 1'b1;
      end
      entry++;
      first = 0;
    end
    return beat;
  endfunction

  // Advance the delivery pointer past a beat that was taken
  task automatic consume_beat(uc_beat_t beat);
    for (int index = 0; index < UcBeatEntries; index++) begin
      if (beat.record_valid[index]) begin
        uc_entry++;
        uc_uop = 0;
      end else if (beat.entry_valid[index]) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (beat.valid[slot] && (int'(beat.entry[slot]) == index)) uc_uop++;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Legacy groups
  // --------------------------------------------------------------------------

  // Groups of up to eight uops with at most one entry start each, carrying
  // the vtype after each uop
  int      lg_entry;
  int      lg_uop;
  int      lg_limit;
  vstate_t lg_vstate;

  task automatic pack_group(int slot_limit, output logic [DeliverWidth-1:0] valid,
                            output uq_uop_t uops[DeliverWidth], output int end_entry,
                            output int end_uop, output vstate_t end_vstate);
    int      entry;
    int      first;
    int      starts;
    vstate_t state;
    valid  = '0;
    uops   = '{default: '0};
    entry  = lg_entry;
    first  = lg_uop;
    state  = lg_vstate;
    starts = 0;
    for (int slot = 0; slot < slot_limit; slot++) begin
      while ((entry < lg_limit) && (first >= entry_at(
          entry
      ))) begin
        entry++;
        first = 0;
      end
      if (entry >= lg_limit) break;
      if (first == 0) begin
        if (starts == 1) break;
        starts++;
      end
      valid[slot]         = 1'b1;
      uops[slot].uop      = entry_uops[slot_of(entry)][first];
      uops[slot].ftq      = ftq_of(entry);
      uops[slot].from_rom = ($urandom_range(0, 15) == 0);
      if (is_setter(uops[slot].uop)) begin
        state.unknown = 1'b0;
        state.vtype   = setter_vtype(uops[slot].uop);
      end
      uops[slot].vstate = state;
      first++;
    end
    end_entry  = entry;
    end_uop    = first;
    end_vstate = state;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  int ready_percent = 70;
  int target_entry;

  task automatic idle_inputs();
    flush_all        = 1'b0;
    legacy_flush     = 1'b0;
    restore_valid    = 1'b0;
    restore_vstate   = '0;
    seq_valid        = '0;
    seq_uop          = '{default: '0};
    dlv_valid        = 1'b0;
    dlv              = '0;
    trim_cut         = 1'b0;
    trim_carry_clear = 1'b0;
    trim_vstate      = '0;
    return_valid     = 1'b0;
    carry_in         = 1'b0;
    return_tag       = '0;
    return_vtype     = '0;
  endtask

  // One clock: inputs are set by the caller, outputs are checked before
  // the rising edge
  task automatic step();
    out_ready = ($urandom_range(0, 99) < ready_percent);
    #1;
    check_cycle();
    @(posedge clk_i);
    cycle++;
    if (cycle - last_progress > Watchdog) begin
      $fatal(1, "watchdog: no uop delivered for %0d cycles in case %s", Watchdog, case_name);
    end
    @(negedge clk_i);
    beat_withdrawn   = 1'b0;
    flush_all        = 1'b0;
    legacy_flush     = 1'b0;
    restore_valid    = 1'b0;
    trim_cut         = 1'b0;
    trim_carry_clear = 1'b0;
    return_valid     = 1'b0;
    carry_in         = 1'b0;
  endtask

  // Legacy path from entry first up to entry last (exclusive). Returns when
  // the last group has left.
  task automatic run_legacy(int first, int last);
    mode        = PATH_LEGACY;
    legacy_base = ftq_of(first);
    lg_entry    = first;
    lg_uop      = 0;
    lg_limit    = last;
    lg_vstate   = m_vstate;
    while (entries_made < last) make_entry();
    forever begin
      logic    [DeliverWidth-1:0] valid;
      uq_uop_t                    uops       [DeliverWidth];
      int                         end_entry;
      int                         end_uop;
      vstate_t                    end_vstate;
      pack_group($urandom_range(1, DeliverWidth), valid, uops, end_entry, end_uop, end_vstate);
      if (valid == '0) break;
      seq_valid = valid;
      seq_uop   = uops;
      do begin
        step();
      end while (!group_fired);
      lg_entry  = end_entry;
      lg_uop    = end_uop;
      lg_vstate = end_vstate;
    end
    seq_valid = '0;

    // Later entries start from the legacy state, and a switch into the uop
    // cache never follows a carry-out
    program_vstate = m_vstate;
    program_carry = 1'b0;
  endtask

  // Uop-cache path from entry first up to entry last (exclusive). Returns
  // the entry that failed its check, or last.
  task automatic run_uop_cache(int first, int last, output int stop);
    mode     = PATH_UC;
    uc_entry = first;
    uc_uop   = 0;
    uc_limit = last;
    while (entries_made < last) make_entry();
    stop = last;
    while (uc_entry < uc_limit) begin
      uc_beat_t beat;
      beat      = pack_beat($urandom_range(1, DeliverWidth), $urandom_range(1, UcBeatEntries));
      uc_base   = ftq_of(uc_entry);
      dlv_valid = 1'b1;
      dlv       = beat;
      do begin
        step();
      end while (!beat_fired);
      dlv_valid = 1'b0;
      if (beat_failed) begin
        stop = uc_entry + beat_fail_entry;
        break;
      end
      consume_beat(beat);
    end
    dlv_valid = 1'b0;
  endtask

  // Entry-stream expectations restart at entry first
  task automatic expect_from(int first);
    next_entry = first;
    next_uop   = 0;
  endtask

  // Mixed traffic: legacy runs, switches into the uop cache at entry
  // boundaries, failed checks that fall back to the legacy path, and
  // restarts of both paths decided by the trim stage
  task automatic random_traffic();
    int entry;
    int restarts;
    directed_start("random");
    mode     = PATH_LEGACY;
    entry    = 0;
    restarts = 0;
    while (cycle < RandomCycles) begin
      int choice;
      int stop;
      choice = $urandom_range(0, 9);
      if (choice < 3) begin
        int last;
        last = entry + $urandom_range(1, 4);
        run_legacy(entry, last);
        entry = last;

        // The last legacy entry ends with an open first half now and then,
        // and the path choice hands its carry over at the switch
        if ($urandom_range(0, 3) == 0) begin
          carry_in = 1'b1;
          step();
          program_carry = 1'b1;
          carry_handovers++;
        end
      end else if (choice < 9) begin
        int last;
        last = entry + $urandom_range(1, 8);
        run_uop_cache(entry, last, stop);
        if (stop < last) begin
          // The path choice flushes the uop cache and the legacy path, and
          // the legacy path refetches from the failed entry
          mode         = PATH_LEGACY;
          legacy_flush = 1'b1;
          step();
          run_legacy(stop, stop + 1);
          entry = stop + 1;
        end else begin
          entry = last;
        end
      end else begin
        restart(entry);
        entry = entries_made;
        restarts++;
      end
      if (entries_made > entry) begin
        // Entries made ahead of a switch are dropped with the program
        entries_made = entry;
      end
    end
    $display(
        "random: %0d cycles, uops %0d cached, %0d legacy, %0d failed, %0d passes, %0d restarts",
        cycle, delivered_uc, delivered_legacy, failures_seen, passes_seen, restarts);
    if ((failures_seen < 50) || (restarts < 20) || (delivered_uc < 10000)) begin
      fail("too little traffic of one kind");
    end
  endtask

  // A back-end restart: both paths start on the target, the legacy path is
  // held, and the trim stage passes or fails the target
  task automatic restart(int entry);
    vstate_t restored;
    int      stop;
    logic    target_failed;
    restored            = '0;
    restored.vtype.vsew = 3'($urandom_range(0, 3));
    restored.unknown    = ($urandom_range(0, 7) == 0);
    restored.tag        = 3'($urandom);
    flush_all           = 1'b1;
    restore_valid       = 1'b1;
    restore_vstate      = restored;
    mode                = PATH_LEGACY;
    step();
    entries_made   = entry;
    program_vstate = kept_resolve(restored);
    program_carry  = 1'b0;
    expect_from(entry);
    target_entry = entry;
    make_entry();

    // Target alone on the uop cache while its legacy uops wait
    mode      = PATH_BOTH;
    trim_ftq  = ftq_of(entry);
    uc_entry  = entry;
    uc_uop    = 0;
    uc_limit  = entry + 1;
    lg_entry  = entry;
    lg_uop    = 0;
    lg_limit  = entry + 1;
    lg_vstate = restored;
    begin
      logic    [DeliverWidth-1:0] valid;
      uq_uop_t                    uops       [DeliverWidth];
      int                         end_entry;
      int                         end_uop;
      vstate_t                    end_vstate;
      pack_group(DeliverWidth, valid, uops, end_entry, end_uop, end_vstate);
      seq_valid = valid;
      seq_uop   = uops;
    end
    target_failed = 1'b0;
    while (uc_entry < uc_limit) begin
      uc_beat_t beat;
      beat      = pack_beat($urandom_range(1, DeliverWidth), 1);
      uc_base   = ftq_of(uc_entry);
      dlv_valid = 1'b1;
      dlv       = beat;
      do begin
        step();
      end while (!beat_fired);
      dlv_valid = 1'b0;
      if (beat_failed) begin
        target_failed = 1'b1;
        break;
      end
      consume_beat(beat);
    end
    dlv_valid = 1'b0;
    seq_valid = '0;
    repeat ($urandom_range(0, 2)) step();
    if (!target_failed && !record_valid) fail("no record for the trim stage");

    // Trim outcome
    if (target_failed || ($urandom_range(0, 3) == 0)) begin
      expect_from(entry);
      mode = PATH_LEGACY;
      step();
      run_legacy(entry, entry + 1);
    end else begin
      if ($urandom_range(0, 1) == 1) begin
        // Shortened target: the cut clears its carry-out
        trim_cut              = 1'b1;
        trim_vstate           = m_vstate;
        trim_vstate.vtype.vta = !trim_vstate.vtype.vta;
        program_vstate        = trim_vstate;
        force_start_zero      = 1'b1;
        program_carry         = 1'b0;
        next_entry            = entry + 1;
        next_uop              = 0;
      end
      mode         = PATH_UC;
      legacy_flush = 1'b1;
      step();
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  // Entry of fixed uops with a given record
  task automatic fixed_entry(int count, logic vec, logic carry_out, offset_t start,
                             logic setter_at_one);
    int         slot;
    uc_record_t r;
    vstate_t    state;
    slot  = slot_of(entries_made);
    state = program_vstate;
    for (int index = 0; index < count; index++) begin
      uop_t u;
      u = random_uop(index, 1'b0);
      u.cls = vec ? CLS_VALU : CLS_ALU;
      u.op = OP_ADD;
      u.cf = CF_NONE;
      if (setter_at_one && (index == 1)) begin
        u.cls = CLS_VSET;
        u.op = OP_VSETIVLI;
        u.imm = 32'h0000_00d1;
        state.unknown = 1'b0;
        state.vtype = setter_vtype(u);
      end
      entry_uops[slot][index] = u;
    end
    r                  = '0;
    r.ftq              = ftq_of(entries_made);
    r.hit              = 1'b1;
    r.start            = start;
    r.vec              = vec || setter_at_one;
    r.entry_vtype      = program_vstate.vtype;
    r.exit_vtype       = state.vtype;
    r.carry_out        = carry_out;
    r.end_parcel       = parcel_t'((count == 0) ? Parcels - 1 : count - 1);
    entry_count[slot]  = count;
    entry_record[slot] = r;
    program_vstate     = state;
    program_carry      = carry_out;
    entries_made++;
  endtask

  // Send one beat and report whether its check failed
  task automatic send_beat(uc_beat_t beat, output logic failed);
    dlv_valid = 1'b1;
    dlv       = beat;
    uc_base   = beat.records[0].ftq;
    do begin
      step();
    end while (!beat_fired);
    dlv_valid = 1'b0;
    failed    = beat_failed;
  endtask

  task automatic directed_start(string name);
    vstate_t state;
    case_name      = name;
    state          = '0;
    state.vtype    = '{vill: 1'b0, vma: 1'b0, vta: 1'b1, vsew: 3'd1, vlmul: 3'd0};
    flush_all      = 1'b1;
    restore_valid  = 1'b1;
    restore_vstate = state;
    mode           = PATH_LEGACY;
    step();
    entries_made   = 0;
    program_vstate = state;
    program_carry  = 1'b0;
    expect_from(0);
    mode     = PATH_UC;
    uc_entry = 0;
    uc_uop   = 0;
  endtask

  task automatic directed_cases();
    logic   failed;
    vtype_t kept;
    ready_percent = 100;

    // Three entries in one beat, the middle one with a setter, in order
    directed_start("three entries");
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b1);
    fixed_entry(3, 1'b1, 1'b0, 0, 1'b0);
    entry_record[2].entry_vtype = setter_vtype(entry_uops[1][1]);
    uc_limit = 3;
    send_beat(pack_beat(8, 3), failed);
    if (failed || (next_entry != 2) || (next_uop != 3)) fail("beat of three entries not delivered");

    // An entry across two beats is checked once, where it starts
    directed_start("entry across beats");
    fixed_entry(12, 1'b1, 1'b0, 0, 1'b0);
    uc_limit = 1;
    send_beat(pack_beat(8, 3), failed);
    consume_beat(dlv);
    restore_valid  = 1'b1;
    restore_vstate = '{unknown: 1'b1, tag: 3'd2, vtype: '0};
    step();
    send_beat(pack_beat(8, 3), failed);
    if (failed) fail("continuing entry checked again");

    // Carry-out followed by a carried-in start passes, a zero start fails
    directed_start("carry state");
    fixed_entry(0, 1'b0, 1'b1, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, CarriedStart, 1'b0);
    fixed_entry(0, 1'b0, 1'b1, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    uc_limit = 4;
    send_beat(pack_beat(8, 2), failed);
    if (failed) fail("carried-in start after a carry-out failed");
    consume_beat(dlv);
    send_beat(pack_beat(8, 2), failed);
    if (!failed || (beat_fail_entry != 1)) fail("zero start after a carry-out passed");

    // Carry handed over at a switch after a legacy entry with an open half
    directed_start("carry handed over");
    carry_in = 1'b1;
    step();
    fixed_entry(2, 1'b0, 1'b0, CarriedStart, 1'b0);
    uc_limit = 1;
    send_beat(pack_beat(8, 1), failed);
    if (failed) fail("carried-in start after a handed-over carry failed");

    // Vector entry against an unknown tracked vtype
    directed_start("unknown vtype");
    restore_valid  = 1'b1;
    restore_vstate = '{unknown: 1'b1, tag: 3'd5, vtype: '0};
    step();
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(2, 1'b1, 1'b0, 0, 1'b0);
    uc_limit = 2;
    send_beat(pack_beat(8, 3), failed);
    if (!failed || (beat_fail_entry != 1)) fail("vector entry passed with an unknown vtype");

    // A failed first entry drops the whole beat
    directed_start("failed first entry");
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    entry_record[0].hit = 1'b0;
    uc_limit = 2;
    send_beat(pack_beat(8, 3), failed);
    if (!failed || (beat_fail_entry != 0) || (next_uop != 0)) fail("failed entry delivered");

    // Backpressure: a beat waits for the tracker and leaves unchanged
    directed_start("backpressure");
    fixed_entry(5, 1'b0, 1'b0, 0, 1'b0);
    uc_limit      = 1;
    ready_percent = 0;
    dlv_valid     = 1'b1;
    dlv           = pack_beat(8, 3);
    uc_base       = ftq_of(0);
    repeat (4) step();
    if (next_uop != 0) fail("beat taken without room");
    ready_percent = 100;
    step();
    dlv_valid = 1'b0;
    if (next_uop != 5) fail("beat not taken with room");

    // Shortened restart target: the cut clears the carry-out and loads the
    // vtype after the last kept uop
    directed_start("shortened target");
    mode         = PATH_BOTH;
    trim_ftq     = ftq_of(0);
    target_entry = 0;
    fixed_entry(4, 1'b0, 1'b1, 0, 1'b1);
    uc_limit = 1;
    send_beat(pack_beat(8, 1), failed);
    step();
    if (!record_valid) fail("target record not shown");
    trim_cut    = 1'b1;
    trim_vstate = program_vstate;
    mode        = PATH_UC;
    step();
    program_carry = 1'b0;
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    uc_entry = 1;
    uc_uop   = 0;
    uc_limit = 2;
    send_beat(pack_beat(8, 1), failed);
    if (failed) fail("entry after a shortened target failed its start check");

    // Legacy last uop for the switch into the uop cache
    directed_start("legacy last uop");
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(5, 1'b0, 1'b0, 0, 1'b0);
    run_legacy(0, 2);
    step();
    if (!legacy_last_valid || (legacy_last_ftq != ftq_of(1))) fail("legacy last uop not shown");
    legacy_flush = 1'b1;
    step();
    if (legacy_last_valid) fail("legacy last uop kept after a legacy flush");

    // A fault uop at the end of an entry is never the legacy last uop
    directed_start("legacy fault uop");
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    entry_uops[slot_of(0)][2].cls = CLS_FAULT;
    entry_uops[slot_of(0)][2].op  = OP_FAULT_ILLEGAL;
    run_legacy(0, 1);
    step();
    if (legacy_last_valid) fail("fault uop shown as the legacy last uop");

    // Reset after a carry-out, in the middle of an entry and with a target
    // record shown. The tracked vtype after reset is the sequencer's, known
    // with vill set (doc/sequencer.rst).
    directed_start("reset");
    mode         = PATH_BOTH;
    trim_ftq     = ftq_of(0);
    target_entry = 0;
    fixed_entry(0, 1'b0, 1'b1, 0, 1'b0);
    fixed_entry(12, 1'b0, 1'b0, CarriedStart, 1'b0);
    uc_limit = 2;
    send_beat(pack_beat(8, 2), failed);
    if (failed) fail("carried-in start after a carry-out failed");
    rst_ni = 1'b0;
    #2;
    rst_ni         = 1'b1;
    m_carry        = 1'b0;
    m_cont         = 1'b0;
    m_last_valid   = 1'b0;
    m_record_shown = 1'b0;
    m_record_ended = 1'b0;
    m_vstate       = '{unknown: 1'b0, tag: '0, vtype: '{vill: 1'b1, default: '0}};
    m_vstate_known = 1'b1;
    m_kept_valid   = '{default: 1'b0};
    mode           = PATH_UC;
    fixed_entry(3, 1'b0, 1'b0, CarriedStart, 1'b0);
    expect_from(2);
    uc_entry = 2;
    uc_uop   = 0;
    uc_limit = 3;
    send_beat(pack_beat(8, 3), failed);
    if (!failed) fail("carried-in start passed in the first beat after reset");

    // Scalar entries under the unknown vtype of a vsetvl report its tag with
    // the youngest entry, and after the return a beat reports nothing
    directed_start("tag use");
    restore_valid  = 1'b1;
    restore_vstate = '{unknown: 1'b1, tag: 3'd6, vtype: '0};
    step();
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    uc_limit = 3;
    send_beat(pack_beat(8, 2), failed);
    consume_beat(dlv);
    if (failed) fail("scalar entries failed under an unknown vtype");
    #1;
    if (!tag_use_valid || (tag_use_tag != 3'd6) || (tag_use_ftq != ftq_of(1))) begin
      fail("tag use of the beat missing");
    end
    return_valid = 1'b1;
    return_tag   = 3'd6;
    return_vtype = '{vill: 1'b0, vma: 1'b1, vta: 1'b0, vsew: 3'd2, vlmul: 3'd1};
    step();
    if (merge_vstate.unknown || (merge_vstate.vtype != return_vtype)) fail("return not applied");
    send_beat(pack_beat(8, 2), failed);
    #1;
    if (tag_use_valid) fail("tag use after the return");

    // A return of an older vsetvl leaves a known state as it is
    kept         = merge_vstate.vtype;
    return_valid = 1'b1;
    return_tag   = 3'd2;
    return_vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: 3'd3, vlmul: 3'd0};
    step();
    if (merge_vstate.unknown || (merge_vstate.vtype != kept)) fail("a return changed a known state");

    // A mispredict restores the unknown state of a vsetvl whose return was
    // kept some cycles earlier. The state resolves at once, so the first
    // uop of the new path, from the uop cache, carries the kept vtype.
    directed_start("kept return");
    return_valid = 1'b1;
    return_tag   = 3'd0;
    return_vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b1, vsew: 3'd1, vlmul: 3'd0};
    kept         = return_vtype;
    step();
    repeat (4) step();
    flush_all      = 1'b1;
    restore_valid  = 1'b1;
    restore_vstate = '{unknown: 1'b1, tag: 3'd0, vtype: '0};
    step();
    if (merge_vstate.unknown || (merge_vstate.vtype != kept)) begin
      fail($sformatf("restored state %h with its return kept, expected vtype %h", merge_vstate,
                     kept));
    end
    program_vstate = '{unknown: 1'b0, tag: 3'd0, vtype: kept};
    fixed_entry(3, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    uc_limit  = 2;
    dlv_valid = 1'b1;
    dlv       = pack_beat(8, 2);
    uc_base   = dlv.records[0].ftq;
    #1;
    if (!out_valid[0] || out_uop[0].vstate.unknown || (out_uop[0].vstate.vtype != kept)) begin
      fail($sformatf("first uop of the new path: valid %0d vstate %h, expected vtype %h",
                     out_valid[0], out_uop[0].vstate, kept));
    end
    do step(); while (!beat_fired);
    dlv_valid = 1'b0;

    // Restart target cached with a carry-out whose final end lies before
    // the open first half: the trim stage clears the carry-out with no cut
    directed_start("target end before carry-out");
    mode         = PATH_BOTH;
    trim_ftq     = ftq_of(0);
    target_entry = 0;
    fixed_entry(4, 1'b0, 1'b1, 0, 1'b0);
    uc_limit = 1;
    send_beat(pack_beat(8, 1), failed);
    step();
    if (!record_valid) fail("target record not shown");
    if (!merge_carry) fail("carry-out of the target record not taken");
    trim_carry_clear = 1'b1;
    mode             = PATH_UC;
    step();
    if (merge_carry) fail("carry-out kept after the trim stage cleared it");
    program_carry = 1'b0;
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    uc_entry = 1;
    uc_uop   = 0;
    uc_limit = 2;
    send_beat(pack_beat(8, 1), failed);
    if (failed) fail("entry after a target that ended before its carry-out failed its start check");

    // Restart target in parcel 15 with the carried-in window behind it: a
    // target whose record ends with a direct jump fails with its window
    directed_start("pair target ending with a jump");
    mode         = PATH_BOTH;
    trim_ftq     = ftq_of(1);
    target_entry = 1;
    fixed_entry(1, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    entry_record[0].jump_mask = parcel_mask_t'(1) << (Parcels - 1);
    uc_limit = 2;
    send_beat(pack_beat(8, 2), failed);
    if (!failed || (beat_fail_entry != 0) || (next_uop != 0)) begin
      fail("pair target ending with a jump delivered");
    end

    directed_start("pair target without a jump");
    mode         = PATH_BOTH;
    trim_ftq     = ftq_of(1);
    target_entry = 1;
    fixed_entry(1, 1'b0, 1'b0, 0, 1'b0);
    fixed_entry(2, 1'b0, 1'b0, 0, 1'b0);
    entry_record[0].jump_mask = parcel_mask_t'(1) << (Parcels - 2);
    uc_limit = 2;
    send_beat(pack_beat(8, 2), failed);
    if (failed) fail("pair target without a jump at its end failed");
    ready_percent = 70;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    mode             = PATH_LEGACY;
    uc_base          = '0;
    legacy_base      = '0;
    trim_ftq         = '0;
    out_ready        = 1'b1;
    beat_withdrawn   = 1'b0;
    m_vstate         = '0;
    m_vstate_known   = 1'b0;
    m_kept_valid     = '{default: 1'b0};
    m_carry          = 1'b0;
    m_cont           = 1'b0;
    m_last_valid     = 1'b0;
    m_record_shown   = 1'b0;
    m_record_ended   = 1'b0;
    m_use_valid      = 1'b0;
    m_use_tag        = '0;
    m_use_ftq        = '0;
    uses_seen        = 0;
    carry_handovers  = 0;
    program_vstate   = '0;
    program_carry    = 1'b0;
    force_start_zero = 1'b0;
    entries_made     = 0;
    target_entry     = 0;
    last_progress    = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    directed_cases();
    random_traffic();

    if (uses_seen == 0) fail("no tag use reported");
    $display("tag uses: %0d", uses_seen);
    if (carry_handovers == 0) fail("no carry handed over at a switch");
    $display("carry handovers: %0d", carry_handovers);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

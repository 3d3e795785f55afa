// ============================================================================
// flu_seq_vtype.sv
// Speculative vtype state, vsetvl tags and kept returns
// ============================================================================

module flu_seq_vtype
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     flush_i,
    input logic     restore_valid_i,
    input vstate_t  restore_vstate_i,
    input ftq_ptr_t restore_ftq_i,

    input logic      return_valid_i,
    input vset_tag_t return_tag_i,
    input vtype_t    return_vtype_i,

    input logic     retire_valid_i,
    input ftq_ptr_t retire_ftq_i,

    input logic                    set_valid_i,
    input vstate_t                 set_vstate_i,
    input logic                    alloc_valid_i,
    input ftq_ptr_t                alloc_ftq_i,
    input logic     [VsetTags-1:0] use_i,
    input logic     [VsetTags-1:0] ckpt_use_i,
    input logic     [VsetTags-1:0] control_i,
    input logic     [VsetTags-1:0] control_young_i,
    input ftq_ptr_t                use_ftq_i,
    input ftq_ptr_t                use_older_ftq_i,
    input logic     [VsetTags-1:0] delivered_i,
    input logic                    drop_valid_i,

    // Uop-cache deliveries under an unknown vtype
    input vstate_t   uc_vstate_i,
    input logic      uc_use_valid_i,
    input vset_tag_t uc_use_tag_i,
    input ftq_ptr_t  uc_use_ftq_i,

    output vstate_t   vstate_o,
    output logic      free_valid_o,
    output vset_tag_t free_tag_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  vstate_t                 current_q;
  vstate_t                 current_d;
  logic     [VsetTags-1:0] pending_q;
  logic     [VsetTags-1:0] pending_d;
  logic     [VsetTags-1:0] returned_q;
  logic     [VsetTags-1:0] returned_d;
  logic     [VsetTags-1:0] held_q;
  logic     [VsetTags-1:0] held_d;
  ftq_ptr_t                last_ftq_q   [VsetTags];
  ftq_ptr_t                last_ftq_d   [VsetTags];
  ftq_ptr_t                control_ftq_q[VsetTags];
  ftq_ptr_t                control_ftq_d[VsetTags];
  logic     [VsetTags-1:0] control_done_q;
  logic     [VsetTags-1:0] control_done_d;
  ftq_ptr_t                first_ftq_q  [VsetTags];
  ftq_ptr_t                first_ftq_d  [VsetTags];
  vtype_t                  kept_q       [VsetTags];
  vtype_t                  kept_d       [VsetTags];
  logic     [VsetTags-1:0] free;

  // --------------------------------------------------------------------------
  // Free tags
  // --------------------------------------------------------------------------

  // The merge's tracked state and a delivery reported in this cycle keep
  // their tag busy until the report has reached the tag table
  logic     [VsetTags-1:0] tracked;

  // Only a control-transfer uop can be named by a mispredict and have its
  // unknown state restored, so once the return of a tag is kept the tag
  // waits only for the retire of the youngest such uop that carries it. A
  // checkpoint or any other uop no longer holds it. Otherwise an entry of
  // vsetvls, which retires only after a uop of the next entry, would hold
  // the tag that the next entry's first vsetvl waits for.
  for (genvar tag = 0; tag < VsetTags; tag++) begin : g_free
    assign tracked[tag] = (current_q.unknown && (current_q.tag == vset_tag_t'(tag))) ||
                          (uc_vstate_i.unknown && (uc_vstate_i.tag == vset_tag_t'(tag))) ||
                          (uc_use_valid_i && (uc_use_tag_i == vset_tag_t'(tag)));
    assign free[tag] = (!pending_q[tag] || (control_done_q[tag] && returned_q[tag])) &&
                       !tracked[tag];
  end

  always_comb begin
    free_tag_o = '0;
    for (int tag = VsetTags - 1; tag >= 0; tag--) begin
      if (free[tag]) begin
        free_tag_o = vset_tag_t'(tag);
      end
    end
  end

  assign free_valid_o = |free;
  assign vstate_o     = current_q;

  // Only the tag of the merge's state is read here
  logic unused_vtype;

  assign unused_vtype = ^uc_vstate_i.vtype;

  // --------------------------------------------------------------------------
  // Current state
  // --------------------------------------------------------------------------

  // A restored unknown state whose return has already arrived takes the
  // kept value, so a mispredict after a vsetvl never waits for a return
  // that will not come again.
  always_comb begin
    current_d = current_q;
    if (restore_valid_i) begin
      current_d = restore_vstate_i;
      if (restore_vstate_i.unknown && returned_q[restore_vstate_i.tag]) begin
        current_d.unknown = 1'b0;
        current_d.vtype   = kept_q[restore_vstate_i.tag];
      end
    end else if (set_valid_i) begin
      current_d = set_vstate_i;
    end

    if (return_valid_i && current_d.unknown && (current_d.tag == return_tag_i)) begin
      current_d.unknown = 1'b0;
      current_d.vtype   = return_vtype_i;
    end
  end

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------

  always_comb begin
    pending_d      = pending_q;
    held_d         = held_q & ~delivered_i;
    returned_d     = returned_q;
    last_ftq_d     = last_ftq_q;
    control_ftq_d  = control_ftq_q;
    control_done_d = control_done_q;
    first_ftq_d    = first_ftq_q;
    kept_d         = kept_q;

    for (int tag = 0; tag < VsetTags; tag++) begin
      if (retire_valid_i && pending_q[tag] && !ftq_older(retire_ftq_i, last_ftq_q[tag])) begin
        pending_d[tag] = 1'b0;
      end
      if (retire_valid_i && !ftq_older(retire_ftq_i, control_ftq_q[tag])) begin
        control_done_d[tag] = 1'b1;
      end

      // A uop-cache entry extends the life of the tag it carries. The report
      // goes ahead of the flush rules below, which then cut it like any use.
      // It does not tell control transfers apart, so it counts as one.
      if (uc_use_valid_i && (uc_use_tag_i == vset_tag_t'(tag))) begin
        if (!pending_d[tag] || ftq_older(last_ftq_d[tag], uc_use_ftq_i)) begin
          last_ftq_d[tag] = uc_use_ftq_i;
        end
        if (control_done_d[tag] || ftq_older(control_ftq_d[tag], uc_use_ftq_i)) begin
          control_ftq_d[tag] = uc_use_ftq_i;
        end
        pending_d[tag]      = 1'b1;
        control_done_d[tag] = 1'b0;
      end

      // Entries younger than the redirect are gone. A tag used only by them
      // is free at once, and any other lives no longer than the redirecting
      // entry.
      if (restore_valid_i && pending_q[tag]) begin
        if (ftq_older(restore_ftq_i, first_ftq_q[tag])) begin
          pending_d[tag] = 1'b0;
        end else if (ftq_older(restore_ftq_i, last_ftq_q[tag])) begin
          last_ftq_d[tag] = restore_ftq_i;
        end
        if (ftq_older(restore_ftq_i, control_ftq_q[tag])) begin
          control_ftq_d[tag] = restore_ftq_i;
        end
      end

      // The restored entry was refetched from the retire pointer, so no uop
      // or entry that carried a tag is left. Only the current state keeps its
      // tag, because its return can still arrive.
      if (drop_valid_i && !tracked[tag]) begin
        pending_d[tag] = 1'b0;
      end

      // A vsetvl still inside the sequencer at a flush takes every use of its
      // tag with it
      if (flush_i && held_q[tag]) begin
        pending_d[tag] = 1'b0;
        held_d[tag]    = 1'b0;
      end

      if (use_i[tag] || ckpt_use_i[tag]) begin
        pending_d[tag]  = 1'b1;
        last_ftq_d[tag] = use_ftq_i;
      end
      if (control_i[tag]) begin
        control_ftq_d[tag]  = control_young_i[tag] ? use_ftq_i : use_older_ftq_i;
        control_done_d[tag] = 1'b0;
      end
    end

    if (return_valid_i) begin
      returned_d[return_tag_i] = 1'b1;
      kept_d[return_tag_i]     = return_vtype_i;
    end

    if (alloc_valid_i) begin
      returned_d[free_tag_o]  = 1'b0;
      pending_d[free_tag_o]   = 1'b1;
      last_ftq_d[free_tag_o]  = use_ftq_i;
      first_ftq_d[free_tag_o] = alloc_ftq_i;
      held_d[free_tag_o]      = 1'b1;
      if (!control_i[free_tag_o]) begin
        control_done_d[free_tag_o] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q            <= '0;
      current_q.vtype.vill <= 1'b1;
      pending_q            <= '0;
      held_q               <= '0;
      returned_q           <= '0;
      last_ftq_q           <= '{default: '0};
      control_ftq_q        <= '{default: '0};
      control_done_q       <= '1;
      first_ftq_q          <= '{default: '0};
      kept_q               <= '{default: '0};
    end else begin
      current_q      <= current_d;
      pending_q      <= pending_d;
      held_q         <= held_d;
      returned_q     <= returned_d;
      last_ftq_q     <= last_ftq_d;
      control_ftq_q  <= control_ftq_d;
      control_done_q <= control_done_d;
      first_ftq_q    <= first_ftq_d;
      kept_q         <= kept_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(AllocOnlyFree_A, alloc_valid_i |-> free_valid_o)
  `FLU_ASSERT(SetNotWithRestore_A, restore_valid_i |-> !set_valid_i)
  `FLU_ASSERT(DropNotWithFlush_A, drop_valid_i |-> !flush_i)
  `FLU_ASSERT(ReturnForLiveTag_A, return_valid_i |-> pending_q[return_tag_i])
  `FLU_ASSERT(ControlIsUse_A, (control_i & ~use_i) == '0)
  `FLU_ASSERT(YoungIsControl_A, (control_young_i & ~control_i) == '0)
  `FLU_ASSERT(StateKnown_A, !$isunknown(current_q))

endmodule

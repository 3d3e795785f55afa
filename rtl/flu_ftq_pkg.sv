// ============================================================================
// flu_ftq_pkg.sv
// Fetch target queue internal types and pointer helpers
// ============================================================================

package flu_ftq_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // Port 0 carries the BP1 correction, ports 1 to PredWindows the BP2 ones
  localparam int unsigned UpdatePorts = 1 + PredWindows;

  typedef logic [FtqDepth-1:0]    ftq_mask_t;
  typedef logic [FtqIdxWidth:0]   ftq_count_t;
  typedef logic [FtqIdxWidth-1:0] ftq_slot_t;

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------

  // Prediction part of an entry, rewritten by corrections and cuts
  typedef struct packed {
    parcel_t    end_parcel;
    logic       taken;
    cf_type_e   cf;
    vaddr_t     target;
  } ftq_pred_t;

  // Cut of one entry at a control transfer by decode or by a resolution
  typedef struct packed {
    ftq_ptr_t   ftq;
    ftq_pred_t  pred;
    logic       mispredict;
  } ftq_cut_t;

  // Delivery path of the entries being delivered. Both paths start on a
  // restart target until the uop cache passes or fails it.
  typedef enum logic [1:0] {
    PATH_LEGACY = 2'd0,
    PATH_UC     = 2'd1,
    PATH_BOTH   = 2'd2
  } path_mode_e;

  // Entry reads of the path choice: one per request port and the entry
  // before the legacy fetch pointer
  localparam int unsigned PathInfoPorts = UcMaxWays + 1;

  // Entry reads of the trim stage and the fill former
  localparam int unsigned AuxInfoPorts = 3;

  // Flush sources in falling priority
  typedef enum logic [2:0] {
    FLUSH_NONE     = 3'd0,
    FLUSH_REDIRECT = 3'd1,
    FLUSH_RESOLVE  = 3'd2,
    FLUSH_DECODE   = 3'd3,
    FLUSH_BP2      = 3'd4,
    FLUSH_BP1      = 3'd5
  } flush_source_e;

  // --------------------------------------------------------------------------
  // Pointer helpers
  // --------------------------------------------------------------------------

  function automatic ftq_count_t ftq_distance(ftq_ptr_t from, ftq_ptr_t to);
    return ftq_count_t'({to.wrap, to.idx} - {from.wrap, from.idx});
  endfunction

  // Order of two pointers counted from base. Unlike ftq_older this holds
  // for a full queue, where head and tail are a whole depth apart.
  function automatic logic ftq_before(ftq_ptr_t ptr, ftq_ptr_t limit, ftq_ptr_t base);
    return ftq_distance(base, ptr) < ftq_distance(base, limit);
  endfunction

  // Same result as ftq_before, from a compare of each pointer with base and
  // one compare of the two, without a subtraction. A pointer below base
  // ranks above every pointer at or past it.
  function automatic logic ftq_below(ftq_ptr_t ptr, ftq_ptr_t limit, ftq_ptr_t base);
    logic [FtqIdxWidth+1:0] ptr_rank;
    logic [FtqIdxWidth+1:0] limit_rank;
    ptr_rank   = {({ptr.wrap, ptr.idx} < {base.wrap, base.idx}), ptr.wrap, ptr.idx};
    limit_rank = {({limit.wrap, limit.idx} < {base.wrap, base.idx}), limit.wrap, limit.idx};
    return ptr_rank < limit_rank;
  endfunction

  function automatic logic ftq_in_range(ftq_ptr_t ptr, ftq_ptr_t head, ftq_ptr_t tail);
    return ftq_before(ptr, tail, head);
  endfunction

  // Slots from head up to but not including tail
  function automatic ftq_mask_t ftq_range_mask(ftq_ptr_t head, ftq_ptr_t tail);
    ftq_mask_t from_head;
    ftq_mask_t below_tail;
    for (int i = 0; i < FtqDepth; i++) begin
      from_head[i]  = (i >= int'(head.idx));
      below_tail[i] = (i < int'(tail.idx));
    end
    return (head.wrap == tail.wrap) ? (from_head & below_tail) : (from_head | below_tail);
  endfunction

  // Bounds of the live pointers, head up to but not including tail, with
  // their order found from the registered pointers ahead of any late pointer
  typedef struct packed {
    ftq_count_t head;
    ftq_count_t tail;
    logic       wrapped;
  } ftq_live_t;

  function automatic ftq_live_t ftq_live_bounds(ftq_ptr_t head, ftq_ptr_t tail);
    ftq_live_t bounds;
    bounds.head    = {head.wrap, head.idx};
    bounds.tail    = {tail.wrap, tail.idx};
    bounds.wrapped = bounds.tail < bounds.head;
    return bounds;
  endfunction

  // Same result as ftq_in_range, from two compares against the bounds
  // instead of a subtraction and a compare
  function automatic logic ftq_live(ftq_live_t bounds, ftq_ptr_t ptr);
    logic from_head;
    logic below_tail;
    from_head  = {ptr.wrap, ptr.idx} >= bounds.head;
    below_tail = {ptr.wrap, ptr.idx} < bounds.tail;
    return bounds.wrapped ? (from_head || below_tail) : (from_head && below_tail);
  endfunction

  function automatic ftq_mask_t ftq_onehot(logic valid, ftq_slot_t slot);
    ftq_mask_t onehot;
    onehot = '0;
    onehot[slot] = valid;
    return onehot;
  endfunction

  // Lowest set bit as a binary tree, so that the depth grows with the log
  // of the queue depth and not with the depth
  function automatic ftq_slot_t ftq_lowest(ftq_mask_t mask);
    logic      [FtqDepth-1:0] found;
    ftq_slot_t                slot [FtqDepth];
    for (int i = 0; i < FtqDepth; i++) begin
      found[i] = mask[i];
      slot[i]  = '0;
    end
    for (int level = 0; level < FtqIdxWidth; level++) begin
      for (int i = 0; i < (FtqDepth >> (level + 1)); i++) begin
        slot[i]  = found[2*i] ? slot[2*i] : (slot[2*i+1] | ftq_slot_t'(1 << level));
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return slot[0];
  endfunction

  // First set slot of mask in queue order from head. The mask must lie inside
  // the occupied range for the wrap bit to follow from head.
  function automatic ftq_ptr_t ftq_first(ftq_mask_t mask, ftq_ptr_t head);
    ftq_mask_t  upper;
    ftq_slot_t  upper_slot;
    ftq_slot_t  any_slot;
    ftq_ptr_t   first;
    for (int i = 0; i < FtqDepth; i++) begin
      upper[i] = mask[i] && (i >= int'(head.idx));
    end
    upper_slot = ftq_lowest(upper);
    any_slot   = ftq_lowest(mask);
    first.idx  = (upper != '0) ? upper_slot : any_slot;
    first.wrap = (upper != '0) ? head.wrap : !head.wrap;
    return first;
  endfunction

endpackage

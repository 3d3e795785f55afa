// ============================================================================
// flu_bpu_pkg.sv
// Branch predictor table formats and hash functions
// ============================================================================

package flu_bpu_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned WinIdxWidth = $clog2(PredWindows);
  localparam int unsigned BankWidth = $clog2(BtbBanks);
  localparam int unsigned TargetWidth = VaWidth - 1;

  localparam int unsigned L0TagWidth = 20;
  localparam int unsigned L0IdxWidth = $clog2(L0BtbEntries);

  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbSets = BtbEntries / (BtbBanks * BtbWays);
  localparam int unsigned BtbSetWidth = $clog2(BtbSets);
  localparam int unsigned BtbTagWidth = 9;
  localparam int unsigned BtbWayWidth = $clog2(BtbWays);

  localparam int unsigned TageRows = 256;
  localparam int unsigned TageRowWidth = $clog2(TageRows);
  localparam int unsigned TageSlots = 4;
  localparam int unsigned TageSlotWidth = $clog2(TageSlots);
  localparam int unsigned TageTagWidth = 10;
  localparam int unsigned TageCtrWidth = 3;
  localparam int unsigned TageUsefulWidth = 2;
  localparam int unsigned TageIdWidth = $clog2(TageTables + 1);

  localparam int unsigned BimCounters = 32;
  localparam int unsigned BimColWidth = $clog2(BimCounters);

  localparam int unsigned IndRows = IndEntries;
  localparam int unsigned IndRowWidth = $clog2(IndRows);
  localparam int unsigned IndTagWidth = 16;

  localparam int unsigned PredTargetBits = 20;

  localparam int unsigned TrainDepth = 4;
  localparam int unsigned SweepRows = IndRows;
  localparam int unsigned SweepWidth = $clog2(SweepRows);

  // --------------------------------------------------------------------------
  // Table entries
  // --------------------------------------------------------------------------

  typedef logic [TargetWidth-1:0] target_t;

  typedef struct packed {
    logic [L0TagWidth-1:0] tag;
    parcel_t               parcel;
    cf_type_e              cf;
    target_t               target;
  } l0_entry_t;

  // One way of a main-BTB set, exactly 64 bits
  typedef struct packed {
    logic                   valid;
    logic [BtbTagWidth-1:0] tag;
    parcel_t                parcel;
    cf_type_e               cf;
    target_t                target;
  } btb_way_t;

  typedef btb_way_t [BtbWays-1:0] btb_set_t;

  typedef struct packed {
    logic                       valid;
    logic [TageTagWidth-1:0]    tag;
    logic [TageCtrWidth-1:0]    ctr;
    logic [TageUsefulWidth-1:0] useful;
  } tage_entry_t;

  typedef tage_entry_t [TageSlots-1:0] tage_row_t;
  typedef logic [BimCounters-1:0][1:0] bim_row_t;

  typedef struct packed {
    logic                   valid;
    logic [IndTagWidth-1:0] tag;
    target_t                target;
  } ind_entry_t;

  // Prediction record carried through the FTQ to training
  typedef struct packed {
    logic [BpMetaWidth-Parcels-PredTargetBits-ParcelWidth-9-1:0] reserved;
    logic [Parcels-1:0]                                          confident;
    logic [PredTargetBits-1:0]                                   pred_target;
    parcel_t                                                     pred_end;
    logic                                                        pred_taken;
    logic                                                        l0_hit;
    logic                                                        btb_hit;
    logic                                                        tage_on;
    logic                                                        tage_hit;
    logic                                                        ind_on;
    logic                                                        ind_hit;
    logic                                                        ras_on;
    logic                                                        tables_valid;
  } bp_meta_fields_t;

  // --------------------------------------------------------------------------
  // Pipeline records
  // --------------------------------------------------------------------------

  // Entry that ends a prediction group, and how it ends
  typedef struct packed {
    logic                   taken;
    logic [WinIdxWidth-1:0] window;
    parcel_t                parcel;
    cf_type_e               cf;
    vaddr_t                 target;
  } bp_end_t;

  typedef struct packed {
    logic                   valid;
    logic                   tables_valid;
    vaddr_t                 pc;
    // First parcel of window 0 that can end the group, past a stale start
    logic [ParcelWidth:0]   first_parcel;
    ftq_ptr_t               ftq;
    logic [WinIdxWidth-1:0] last;
    bp_end_t                pred;
    bp_end_t                l0;
    ghist_t                 ghist;
    logic                   l0_on;
    logic                   tage_on;
    logic                   ind_on;
    logic                   ras_on;
  } bp_group_t;

  typedef struct packed {
    logic                   found;
    parcel_t                parcel;
    logic [    BtbWays-1:0] onehot;
  } way_pick_t;

  typedef enum logic [1:0] {
    UPD_READ  = 2'd0,
    UPD_CALC  = 2'd1,
    UPD_WRITE = 2'd2
  } upd_phase_e;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // First way, by parcel, that ends the window taken. Every pair of ways is
  // ordered by parcel, and equal parcels by way, so that the pick needs no
  // priority encoder over the parcels.
  function automatic way_pick_t first_taken(btb_set_t set, logic [BtbWays-1:0] valid,
                                            logic [Parcels-1:0] taken);
    way_pick_t               pick;
    logic      [BtbWays-1:0] ways;
    logic                    beaten;
    for (int unsigned way = 0; way < BtbWays; way++) begin
      ways[way] = valid[way] && ((set[way].cf != CF_BRANCH) || taken[set[way].parcel]);
    end
    pick.found  = |ways;
    pick.parcel = '0;
    for (int unsigned way = 0; way < BtbWays; way++) begin
      beaten = 1'b0;
      for (int unsigned other = 0; other < BtbWays; other++) begin
        if (other < way) begin
          beaten = beaten || (ways[other] && (set[other].parcel <= set[way].parcel));
        end else if (other > way) begin
          beaten = beaten || (ways[other] && (set[other].parcel < set[way].parcel));
        end
      end
      pick.onehot[way] = ways[way] && !beaten;
      pick.parcel      = pick.parcel | ({ParcelWidth{pick.onehot[way]}} & set[way].parcel);
    end
    return pick;
  endfunction

  // Way of a set picked one-hot
  function automatic btb_way_t onehot_way(btb_set_t set, logic [BtbWays-1:0] onehot);
    btb_way_t way_data;
    way_data = '0;
    for (int unsigned way = 0; way < BtbWays; way++) begin
      way_data = way_data | ({$bits(btb_way_t){onehot[way]}} & set[way]);
    end
    return way_data;
  endfunction

  function automatic logic end_differs(bp_end_t a, bp_end_t b);
    return (a.window != b.window) || (a.taken != b.taken)
        || (a.taken && ((a.parcel != b.parcel) || (a.cf != b.cf) || (a.target != b.target)));
  endfunction

  function automatic vaddr_t window_base(window_addr_t window);
    return {window, {WindowLsb{1'b0}}};
  endfunction

  function automatic vaddr_t target_to_vaddr(target_t target);
    return {target, 1'b0};
  endfunction

  // Geometric series from 4 to the full history
  function automatic int unsigned tage_hist_length(int unsigned table_id);
    case (table_id)
      0:       return 4;
      1:       return 7;
      2:       return 12;
      3:       return 21;
      4:       return 37;
      default: return GhistWidth;
    endcase
  endfunction

  function automatic logic [15:0] fold_history(ghist_t history, int unsigned length,
                                               int unsigned width);
    logic [15:0] folded;
    folded = '0;
    for (int unsigned bit_id = 0; bit_id < GhistWidth; bit_id++) begin
      if (bit_id < length) begin
        folded[bit_id%width] = folded[bit_id%width] ^ history[bit_id];
      end
    end
    return folded;
  endfunction

  function automatic logic [15:0] fold_window(window_addr_t window, int unsigned lsb,
                                              int unsigned width);
    logic [15:0] folded;
    folded = '0;
    for (int unsigned bit_id = 0; bit_id < WindowAddrWidth; bit_id++) begin
      if (bit_id >= lsb) begin
        folded[(bit_id-lsb)%width] = folded[(bit_id-lsb)%width] ^ window[bit_id];
      end
    end
    return folded;
  endfunction

  // --------------------------------------------------------------------------
  // Index and tag functions
  // --------------------------------------------------------------------------

  // Each hash takes whole window addresses and uses only some of their bits
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [BankWidth-1:0] window_bank(window_addr_t window);
    return window[BankWidth-1:0];
  endfunction


  function automatic logic [BtbSetWidth-1:0] btb_index(window_addr_t window);
    return window[BankWidth+:BtbSetWidth];
  endfunction

  function automatic logic [BtbTagWidth-1:0] btb_tag(window_addr_t window);
    return BtbTagWidth'(fold_window(window, BankWidth + BtbSetWidth, BtbTagWidth));
  endfunction

  function automatic logic [TageRowWidth-1:0] bim_index(window_addr_t window);
    return window[BankWidth+:TageRowWidth];
  endfunction

  function automatic logic [BimColWidth-1:0] bim_column(window_addr_t window, parcel_t parcel);
    return {window[BankWidth+TageRowWidth], parcel};
  endfunction

  function automatic logic [TageRowWidth-1:0] tage_index(int unsigned table_id,
                                                         window_addr_t window, ghist_t history);
    logic [TageRowWidth-1:0] index;
    index = window[BankWidth+:TageRowWidth] ^ window[BankWidth+TageRowWidth+:TageRowWidth];
    index = index ^ TageRowWidth'(fold_history(history, tage_hist_length(table_id), TageRowWidth));
    return index;
  endfunction

  // The parcel's upper bits are added by tage_slot_tag
  function automatic logic [TageTagWidth-1:0] tage_tag(int unsigned table_id, window_addr_t window,
                                                       ghist_t history);
    logic [TageTagWidth-1:0] tag;
    tag = window[BankWidth+2*TageRowWidth-4+:TageTagWidth];
    tag = tag ^ TageTagWidth'(fold_history(history, tage_hist_length(table_id), TageTagWidth));
    tag = tag ^ {(TageTagWidth - 1)
                 '(fold_history(history, tage_hist_length(table_id), TageTagWidth - 1)), 1'b0};
    return tag;
  endfunction

  function automatic logic [TageTagWidth-1:0] tage_slot_tag(logic [TageTagWidth-1:0] tag,
                                                            parcel_t parcel);
    return tag ^ TageTagWidth'(parcel >> TageSlotWidth);
  endfunction

  function automatic logic [IndRowWidth-1:0] ind_index(window_addr_t window, parcel_t parcel,
                                                       ghist_t history);
    logic [IndRowWidth-1:0] index;
    index = window[IndRowWidth-1:0] ^ {parcel, {(IndRowWidth - ParcelWidth) {1'b0}}};
    index = index ^ IndRowWidth'(fold_history(history, 16, IndRowWidth));
    return index;
  endfunction

  function automatic logic [IndTagWidth-1:0] ind_tag(window_addr_t window, parcel_t parcel,
                                                     ghist_t history);
    logic [IndTagWidth-1:0] tag;
    tag = window[IndRowWidth+:IndTagWidth] ^ {parcel, {(IndTagWidth - ParcelWidth) {1'b0}}};
    tag = tag ^ IndTagWidth'(fold_history(history, 24, IndTagWidth));
    return tag;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // A record in the first window of a group counts from the start parcel on,
  // or after it when the start parcel is stale
  function automatic logic in_group(parcel_t parcel, parcel_t start, logic stale);
    return (parcel >= start) && !(stale && (parcel == start));
  endfunction

  // Parcel mask of the instructions from start to end inclusive
  function automatic logic [Parcels-1:0] parcel_range(parcel_t start, parcel_t last);
    logic [Parcels-1:0] range_mask;
    for (int unsigned parcel = 0; parcel < Parcels; parcel++) begin
      range_mask[parcel] = (parcel >= start) && (parcel <= last);
    end
    return range_mask;
  endfunction

  // Conditional branches of a trained entry. Every control transfer before
  // the end was not taken, so it is conditional.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Parcels-1:0] conditional_mask(bp_train_t train);
    logic    [Parcels-1:0] mask;
    parcel_t               start;
    start = train.pc[WindowLsb-1:1];
    mask = train.branch_mask & parcel_range(start, train.end_parcel);
    mask[train.end_parcel] = (start <= train.end_parcel) && ((train.cf == CF_BRANCH)
        || ((train.cf == CF_NONE) && train.branch_mask[train.end_parcel]));
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries of a group up to and including the last one
  function automatic logic [PredWindows-1:0] group_mask(logic [WinIdxWidth-1:0] last);
    logic [PredWindows-1:0] mask;
    for (int window = 0; window < PredWindows; window++) begin
      mask[window] = (window <= int'(last));
    end
    return mask;
  endfunction

  // Window of a group by its index. The index is two bits wide for three
  // windows, so it is decoded here, and the unused value 3 reads window 0
  // instead of passing the array's end.
  function automatic window_addr_t window_at(window_addr_t windows[PredWindows],
                                             logic [WinIdxWidth-1:0] index);
    window_addr_t result;
    result = windows[0];
    for (int window = 1; window < PredWindows; window++) begin
      if (index == WinIdxWidth'(window)) result = windows[window];
    end
    return result;
  endfunction

  function automatic ftq_ptr_t ftq_at(ftq_ptr_t pointers[PredWindows],
                                      logic [WinIdxWidth-1:0] index);
    ftq_ptr_t result;
    result = pointers[0];
    for (int window = 1; window < PredWindows; window++) begin
      if (index == WinIdxWidth'(window)) result = pointers[window];
    end
    return result;
  endfunction

  function automatic logic is_indirect(cf_type_e cf);
    return (cf == CF_IND) || (cf == CF_IND_CALL);
  endfunction

  function automatic logic is_call(cf_type_e cf);
    return (cf == CF_CALL) || (cf == CF_IND_CALL);
  endfunction

endpackage

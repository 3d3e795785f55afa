// ============================================================================
// flu_uop_cache_pack.sv
// Uop cache pack stage, uop buffer and delivery beats
// ============================================================================

module flu_uop_cache_pack
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  uc_read_entry_t                        read_entries_i[ UcReqPorts],
    input  uc_kill_t                              kill_i,
    input  uc_lane_t                              read_lanes_i  [UcReadLanes],
    input  uc_row_t                               bank_rdata_i  [     UcWays],
    input  logic                                  flush_all_i,
    input  fetch_flush_t                          fetch_flush_i,
    output logic           [     UcPackWidth-1:0] room_uops_o,
    output logic           [UcPackEntryWidth-1:0] room_entries_o,
    output logic                                  failed_o,
    output ftq_ptr_t                              failed_ftq_o,
    output logic                                  dlv_valid_o,
    output uc_beat_t                              dlv_o,
    input  logic                                  dlv_ready_i
);

  `include "flu_assert.svh"

  // The buffer is a ring of rows of eight columns, so that a way's slots and
  // a beat's slots each take one place in every column
  localparam int unsigned Columns = UcBeatSlots;
  localparam int unsigned Rows = UcPackSlots / Columns;
  localparam int unsigned ColumnWidth = $clog2(Columns);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned SlotIdxWidth = $clog2(UcPackSlots);
  localparam int unsigned EntryIdxWidth = $clog2(UcPackEntries);
  localparam int unsigned CumWidth = $clog2(UcWindowUops * UcBeatEntries + 1);
  localparam int unsigned MaxOffset = (UcReadLanes - 1) * UcUopsPerWay;

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [SlotIdxWidth:0] step_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;
  typedef logic [UcPackWidth-1:0] uop_total_t;
  typedef logic [UcPackEntryWidth-1:0] entry_total_t;
  typedef logic [CumWidth-1:0] cum_t;

  // Buffer place with the lap of the ring, so that a distance of a whole
  // ring differs from none
  typedef struct packed {
    logic      lap;
    slot_idx_t index;
  } place_t;

  typedef struct packed {
    uc_record_t record;
    uc_total_t  count;
    place_t     base;
  } pack_entry_t;

  // One buffered uop with its stack delta from the data row
  typedef struct packed {
    uop_t      uop;
    sp_delta_t sp_rel;
    logic      sp_abs;
    logic      sp_reset;
  } pack_slot_t;

  function automatic logic flushed(ftq_ptr_t ftq);
    return flush_all_i ||
        (fetch_flush_i.valid && (fetch_flush_i.all || !ftq_older(ftq, fetch_flush_i.from)));
  endfunction

  // Ring arithmetic over the places, for steps up to a whole ring
  function automatic place_t place_add(place_t place, step_t step);
    logic   [SlotIdxWidth:0] sum;
    place_t                  result;
    sum          = {1'b0, place.index} + step;
    result.lap   = place.lap;
    if (sum >= (SlotIdxWidth + 1)'(UcPackSlots)) begin
      sum        = sum - (SlotIdxWidth + 1)'(UcPackSlots);
      result.lap = !place.lap;
    end
    result.index = sum[SlotIdxWidth-1:0];
    return result;
  endfunction

  function automatic int unsigned place_distance(place_t from, place_t to);
    return (to.lap == from.lap) ? int'(to.index) - int'(from.index) :
        int'(to.index) + UcPackSlots - int'(from.index);
  endfunction

  function automatic row_t row_next(row_t row);
    return (int'(row) == Rows - 1) ? '0 : row + 1'b1;
  endfunction

  // Place a step of at most three rows on, by the column sum and the rows
  // it carries into
  function automatic place_t place_step(place_t place, uc_total_t step);
    logic [ColumnWidth+1:0] reach;
    logic [   RowWidth:0] row;
    place_t               result;
    reach      = (ColumnWidth + 2)'(place.index[ColumnWidth-1:0]) + (ColumnWidth + 2)'(step);
    row        = (RowWidth + 1)'(place.index[SlotIdxWidth-1:ColumnWidth]) +
        (RowWidth + 1)'(reach[ColumnWidth+1:ColumnWidth]);
    result.lap = place.lap;
    if (row >= (RowWidth + 1)'(Rows)) begin
      row        = row - (RowWidth + 1)'(Rows);
      result.lap = !place.lap;
    end
    result.index = {row[RowWidth-1:0], reach[ColumnWidth-1:0]};
    return result;
  endfunction

  // Row of a column's place among the eight places from a first place on
  function automatic row_t row_from(slot_idx_t first, column_t column);
    row_t row;
    row = row_t'(first[SlotIdxWidth-1:ColumnWidth]);
    return (column < first[ColumnWidth-1:0]) ? row_next(row) : row;
  endfunction

  // --------------------------------------------------------------------------
  // Read stage registers
  // --------------------------------------------------------------------------

  uc_read_entry_t                   entries_q       [ UcReqPorts];
  logic           [ UcReqPorts-1:0] entries_valid_q;
  uc_lane_t                         lanes_q         [UcReadLanes];
  logic           [UcReadLanes-1:0] lanes_valid_q;
  uc_way_mask_t                     end_way_q       [UcReadLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_valid_q <= '0;
      lanes_valid_q   <= '0;
    end else begin
      for (int entry = 0; entry < UcReqPorts; entry++) begin
        entries_valid_q[entry] <= read_entries_i[entry].valid;
      end
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        lanes_valid_q[lane] <= read_lanes_i[lane].valid;
      end
    end
  end

  // The data registers load every cycle, so their enables wait for no take.
  // The uop ends are read through a one-hot copy of each lane's way, so the
  // kept counts do not wait for the buffer tree of the wide row select.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      entries_q[entry] <= read_entries_i[entry];
    end
    for (int lane = 0; lane < UcReadLanes; lane++) begin
      lanes_q[lane]   <= read_lanes_i[lane];
      end_way_q[lane] <= UcWays'(1) << read_lanes_i[lane].way;
    end
  end

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------

  // The check of cycle 2 takes the registered part of cycle 1 and fails a
  // record that an event of the request cycle touched. It reads no data, so
  // a failure here stays off the data path. The mask checks read the window
  // description of the data row and only mark the entry's record.
  logic [UcReqPorts-1:0] entry_ok;

  always_comb begin
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      entry_ok[entry] = entries_q[entry].enable && entries_q[entry].ok &&
          !uc_killed(kill_i, entries_q[entry].rec, !entries_q[entry].now);
    end
  end

  // --------------------------------------------------------------------------
  // Entries of the read stage
  // --------------------------------------------------------------------------

  // An entry is written when every older entry of its cycle passed the check
  // above. The record's counts bound the uops in flight for the room.
  logic         [ UcReqPorts-1:0] entry_written;
  uc_total_t    [ UcReqPorts-1:0] entry_full;
  uc_count_t    [UcReadLanes-1:0] lane_full;
  uop_total_t                     inflight_uops;
  entry_total_t                   inflight_entries;

  always_comb begin
    logic       older_ok;
    uop_total_t total;

    older_ok         = 1'b1;
    total            = '0;
    inflight_entries = '0;
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      entry_written[entry] = entries_valid_q[entry] && older_ok;
      entry_full[entry]    = '0;
      if (entries_valid_q[entry] && entries_q[entry].rec.hit) begin
        for (int part = 0; part < UcMaxWays; part++) begin
          entry_full[entry] = entry_full[entry] + uc_total_t'(entries_q[entry].rec.counts[part]);
        end
      end
      if (entries_valid_q[entry]) begin
        inflight_entries = inflight_entries + entry_total_t'(1);
      end
      total    = total + uop_total_t'(entry_full[entry]);
      older_ok = older_ok && (!entries_valid_q[entry] || entry_ok[entry]);
    end
    inflight_uops = total;

    for (int lane = 0; lane < UcReadLanes; lane++) begin
      lane_full[lane] = '0;
      for (int entry = 0; entry < UcReqPorts; entry++) begin
        for (int part = 0; part < UcMaxWays; part++) begin
          if ((lanes_q[lane].entry == uc_req_idx_t'(entry)) &&
              (uc_part_t'(part) == lanes_q[lane].part) && lanes_valid_q[lane] &&
              entries_valid_q[entry]) begin
            lane_full[lane] = entries_q[entry].rec.counts[part];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data rows
  // --------------------------------------------------------------------------

  // Each slot of a row holds a uop and its instruction's last parcel, and
  // the row ends with the window description. A slot is kept when its uop
  // ends at or before the entry's end, and the kept slots of an entry are a
  // prefix of its uops because the ends rise through the entry.
  uc_row_t    [UcReadLanes-1:0]                   lane_rows;
  uop_t       [UcReadLanes-1:0][UcUopsPerWay-1:0] lane_uops;
  pack_slot_t [UcReadLanes-1:0][UcUopsPerWay-1:0] lane_slots;
  parcel_t    [UcReadLanes-1:0][UcUopsPerWay-1:0] lane_ends;
  uc_desc_t   [UcReadLanes-1:0]                   lane_desc;
  parcel_t    [UcReadLanes-1:0]                   lane_end;
  logic       [UcReadLanes-1:0][UcUopsPerWay-1:0] write_slot;
  logic       [UcReadLanes-1:0][UcUopsPerWay-1:0] keep;

  always_comb begin
    for (int lane = 0; lane < UcReadLanes; lane++) begin
      lane_rows[lane] = bank_rdata_i[lanes_q[lane].way];
      lane_desc[lane] = uc_desc_t'(lane_rows[lane][UcDescLsb+:$bits(uc_desc_t)]);

      // End of the lane's entry, by a select that cannot read past the array
      lane_end[lane] = entries_q[0].end_parcel;
      for (int entry = 1; entry < UcReqPorts; entry++) begin
        if (lanes_q[lane].entry == uc_req_idx_t'(entry)) begin
          lane_end[lane] = entries_q[entry].end_parcel;
        end
      end

      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        lane_uops[lane][slot] =
            uop_t'(lane_rows[lane][slot*UcSlotBits+:UcUopBits]);
        lane_slots[lane][slot] = '{
            uop: lane_uops[lane][slot],
            sp_rel: lane_desc[lane].sp_rel[slot],
            sp_abs: lane_desc[lane].sp_abs[slot],
            sp_reset: lane_desc[lane].sp_reset[slot]
        };
        lane_ends[lane][slot] = '0;
        for (int way = 0; way < UcWays; way++) begin
          lane_ends[lane][slot] = lane_ends[lane][slot] |
              (parcel_t'(bank_rdata_i[way][slot*UcSlotBits+UcUopBits+:ParcelWidth]) &
               {ParcelWidth{end_way_q[lane][way]}});
        end
        write_slot[lane][slot] = (uc_count_t'(slot) < lane_full[lane]);
        keep[lane][slot] = write_slot[lane][slot] &&
            (lane_ends[lane][slot] <= lane_end[lane]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Kept counts and places
  // --------------------------------------------------------------------------

  // Only the uops that each entry keeps are placed, in lane order behind the
  // buffer's tail, so a shortened entry leaves no gap before a younger one.
  // The uops of an entry that fails the registered check, and of the younger
  // entries of its cycle, are neither placed nor counted. Their lanes come
  // after every open lane, so the places are formed from the kept slots
  // alone and the check of cycle 2 only gates the writes and the counts.
  logic      [UcReadLanes-1:0] lane_open;
  uc_count_t [UcReadLanes-1:0] lane_size;
  logic      [UcReadLanes-1:0][UcUopsPerWay:0] size_hot;
  logic      [UcReadLanes-1:0][  MaxOffset:0] offset_hot;
  uc_total_t [ UcReqPorts-1:0] entry_size;
  uc_total_t [ UcReqPorts-1:0] entry_total;
  uc_total_t [ UcReqPorts-1:0] entry_base;

  always_comb begin
    for (int lane = 0; lane < UcReadLanes; lane++) begin
      lane_open[lane] = 1'b0;
      for (int entry = 0; entry < UcReqPorts; entry++) begin
        if (lanes_q[lane].entry == uc_req_idx_t'(entry)) begin
          lane_open[lane] = entry_written[entry] && entry_ok[entry];
        end
      end
      // The size is read at the last kept slot, because they form a prefix
      lane_size[lane] = '0;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        if (keep[lane][slot] &&
            ((slot == UcUopsPerWay - 1) || !keep[lane][(slot+1)%UcUopsPerWay])) begin
          lane_size[lane] = lane_size[lane] | uc_count_t'(slot + 1);
        end
      end
      for (int size = 0; size <= UcUopsPerWay; size++) begin
        size_hot[lane][size] = ((size == 0) || keep[lane][(size+UcUopsPerWay-1)%UcUopsPerWay]) &&
            ((size == UcUopsPerWay) || !keep[lane][size%UcUopsPerWay]);
      end
    end

    // One-hot offsets of the lanes, summed without a carry chain
    offset_hot = '0;
    offset_hot[0][0] = 1'b1;
    for (int lane = 1; lane < UcReadLanes; lane++) begin
      for (int from = 0; from <= MaxOffset; from++) begin
        for (int size = 0; size <= UcUopsPerWay; size++) begin
          if (from + size <= MaxOffset) begin
            offset_hot[lane][from+size] = offset_hot[lane][from+size] ||
                (offset_hot[lane-1][from] && size_hot[lane-1][size]);
          end
        end
      end
    end

    for (int entry = 0; entry < UcReqPorts; entry++) begin
      entry_size[entry] = '0;
      entry_base[entry] = '0;
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        if (lanes_q[lane].entry == uc_req_idx_t'(entry)) begin
          entry_size[entry] = entry_size[entry] + uc_total_t'(lane_size[lane]);
        end
        if (lanes_q[lane].entry < uc_req_idx_t'(entry)) begin
          entry_base[entry] = entry_base[entry] + uc_total_t'(lane_size[lane]);
        end
      end
      entry_total[entry] = entry_ok[entry] ? entry_size[entry] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Mask checks
  // --------------------------------------------------------------------------

  logic     [UcReqPorts-1:0] entry_hit;
  logic     [UcReqPorts-1:0] entry_live;
  uc_desc_t [UcReqPorts-1:0] entry_desc;
  vtype_t   [UcReqPorts-1:0] setter_vtype;

  always_comb begin
    logic taken;

    for (int entry = 0; entry < UcReqPorts; entry++) begin
      entry_desc[entry] = '0;
      entry_desc[entry].exit_vtype = entries_q[entry].rec.entry_vtype;
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        if (lanes_valid_q[lane] && (lanes_q[lane].entry == uc_req_idx_t'(entry)) &&
            (lanes_q[lane].part == '0)) begin
          entry_desc[entry] = lane_desc[lane];
        end
      end
      taken = entries_q[entry].taken ||
          (entries_q[entry].taken_cf &&
           entry_desc[entry].cf_mask[entries_q[entry].end_parcel]);
      entry_hit[entry] = entry_ok[entry] && uc_mask_hit(
          entry_desc[entry], entries_q[entry].rec.end_parcel, entries_q[entry].end_parcel, taken
      );
    end
  end

  always_comb begin
    failed_o     = 1'b0;
    failed_ftq_o = entries_q[0].ftq;
    for (int entry = UcReqPorts - 1; entry >= 0; entry--) begin
      entry_live[entry] = entry_written[entry] && !flushed(entries_q[entry].ftq);
      if (entry_written[entry] && !entry_ok[entry]) begin
        failed_o     = 1'b1;
        failed_ftq_o = entries_q[entry].ftq;
      end
    end
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      setter_vtype[entry] = entries_q[entry].rec.entry_vtype;
    end

    for (int entry = 0; entry < UcReqPorts; entry++) begin
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        for (int slot = 0; slot < UcUopsPerWay; slot++) begin
          if (keep[lane][slot] && (lanes_q[lane].entry == uc_req_idx_t'(entry)) && uc_sets_vtype(
                  lane_uops[lane][slot]
              )) begin
            setter_vtype[entry] = uc_vtype_of(lane_uops[lane][slot]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry records
  // --------------------------------------------------------------------------

  // A shortened hit clears carry-out and takes the exit vtype from the last
  // kept vtype setter, or the entry vtype when none is kept. An entry that
  // fails a mask check keeps its uops behind a failed record, so the places
  // of the younger entries stay as they were.
  uc_record_t [UcReqPorts-1:0] new_records;

  // The stack delta after the last kept uop of a shortened hit is the delta
  // before the first uop it drops.
  sp_delta_t [UcReqPorts-1:0] cut_net;
  logic      [UcReqPorts-1:0] cut_net_abs;

  // The first dropped slot of a lane follows its last kept one, and only
  // the first lane of an entry with a dropped slot counts
  logic      [UcReadLanes-1:0][UcUopsPerWay-1:0] first_drop;
  sp_delta_t [UcReadLanes-1:0]                   drop_net;
  logic      [UcReadLanes-1:0]                   drop_net_abs;

  always_comb begin
    logic found;

    for (int lane = 0; lane < UcReadLanes; lane++) begin
      drop_net[lane]     = '0;
      drop_net_abs[lane] = 1'b0;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        first_drop[lane][slot] = write_slot[lane][slot] && !keep[lane][slot] &&
            ((slot == 0) || keep[lane][(slot+UcUopsPerWay-1)%UcUopsPerWay]);
        if (first_drop[lane][slot]) begin
          drop_net[lane]     = drop_net[lane] | lane_desc[lane].sp_rel[slot];
          drop_net_abs[lane] = drop_net_abs[lane] | lane_desc[lane].sp_abs[slot];
        end
      end
    end

    for (int entry = 0; entry < UcReqPorts; entry++) begin
      cut_net[entry]     = entry_desc[entry].sp_net;
      cut_net_abs[entry] = entry_desc[entry].sp_net_abs;
      found              = 1'b0;
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        if (!found && lanes_valid_q[lane] && (lanes_q[lane].entry == uc_req_idx_t'(entry)) &&
            (first_drop[lane] != '0)) begin
          found              = 1'b1;
          cut_net[entry]     = drop_net[lane];
          cut_net_abs[entry] = drop_net_abs[lane];
        end
      end
    end
  end

  always_comb begin
    logic shortened;

    for (int entry = 0; entry < UcReqPorts; entry++) begin
      shortened = entries_q[entry].short_end;
      new_records[entry] = '0;
      new_records[entry].ftq = entries_q[entry].ftq;
      new_records[entry].hit = entry_hit[entry];
      if (entry_hit[entry]) begin
        new_records[entry].start = entries_q[entry].rec.start;
        new_records[entry].vec = entries_q[entry].rec.vec;
        new_records[entry].entry_vtype = entries_q[entry].rec.entry_vtype;
        new_records[entry].exit_vtype  = shortened ?
            setter_vtype[entry] : entry_desc[entry].exit_vtype;
        new_records[entry].carry_out = entries_q[entry].rec.carry_out && !shortened;
        new_records[entry].end_parcel = entries_q[entry].rec.end_parcel;
        new_records[entry].cf_mask = entry_desc[entry].cf_mask;
        new_records[entry].jump_mask = entry_desc[entry].jump_mask;
        new_records[entry].iend_mask = entry_desc[entry].iend_mask;
        new_records[entry].sp_net = shortened ? cut_net[entry] : entry_desc[entry].sp_net;
        new_records[entry].sp_net_abs = shortened ? cut_net_abs[entry] :
            entry_desc[entry].sp_net_abs;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------

  pack_slot_t         uops_q         [Rows][Columns];
  pack_entry_t        ring_q         [UcPackEntries];
  place_t             uop_head_q;
  place_t             uop_head_d;
  uop_total_t         uop_count_q;
  uop_total_t         uop_count_d;
  entry_idx_t         entry_head_q;
  entry_idx_t         entry_head_d;
  entry_total_t       entry_count_q;
  entry_total_t       entry_count_d;
  uc_total_t          done_q;
  uc_total_t          done_d;
  logic               held_q;
  logic               held_d;
  logic         [1:0] held_entries_q;
  logic         [1:0] held_entries_d;
  place_t             uop_tail;
  entry_idx_t         entry_tail;

  assign uop_tail       = place_add(uop_head_q, step_t'(uop_count_q));
  assign entry_tail     = entry_head_q + entry_idx_t'(entry_count_q);
  assign room_uops_o    = uop_total_t'(UcPackSlots) - uop_count_q - inflight_uops;
  assign room_entries_o = entry_total_t'(UcPackEntries) - entry_count_q - inflight_entries;

  // --------------------------------------------------------------------------
  // Beat
  // --------------------------------------------------------------------------

  // A beat takes up to three entries from the head. An entry ends in the
  // beat when its last uop fits, and an entry without uops ends as soon as
  // the entries before it have ended. While a beat waits for ready, the
  // number of entries it may show is frozen so that it cannot grow.
  pack_entry_t [UcBeatEntries-1:0] beat_entries;
  logic        [UcBeatEntries-1:0] present;
  logic        [UcBeatEntries-1:0] ends;
  cum_t        [UcBeatEntries-1:0] cum;
  int unsigned                     avail;
  int unsigned                     slots;
  int unsigned                     ended;

  // Each column holds one slot of the beat. Its row is decoded from the
  // next head a cycle early, so the column reads are one-hot selects from
  // flops, and the columns turn into beat order by the head's column.
  logic        [         Rows-1:0] column_select_q[      Columns];
  logic        [UcPackEntries-1:0] entry_select_q [UcBeatEntries];
  pack_slot_t                      column_uops    [      Columns];
  pack_slot_t                      beat_uops      [  UcBeatSlots];

  always_comb begin
    pack_slot_t turned[Columns];
    pack_slot_t step  [Columns];

    for (int column = 0; column < Columns; column++) begin
      column_uops[column] = '0;
      for (int row = 0; row < Rows; row++) begin
        column_uops[column] = column_uops[column] |
            (uops_q[row][column] & {$bits(pack_slot_t) {column_select_q[column][row]}});
      end
    end

    // Left rotation by the head's column
    for (int column = 0; column < Columns; column++) begin
      turned[column] = column_uops[column];
    end
    for (int stage = 0; stage < ColumnWidth; stage++) begin
      for (int column = 0; column < Columns; column++) begin
        step[column] = uop_head_q.index[stage] ? turned[(column+(1<<stage))%Columns] :
            turned[column];
      end
      for (int column = 0; column < Columns; column++) begin
        turned[column] = step[column];
      end
    end
    for (int slot = 0; slot < UcBeatSlots; slot++) begin
      beat_uops[slot] = turned[slot];
    end

    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      beat_entries[entry] = '0;
      for (int index = 0; index < UcPackEntries; index++) begin
        beat_entries[entry] = beat_entries[entry] |
            (ring_q[index] & {$bits(pack_entry_t) {entry_select_q[entry][index]}});
      end
    end
  end

  always_comb begin
    cum_t reach;
    logic older_ends;

    avail = (int'(entry_count_q) < UcBeatEntries) ? int'(entry_count_q) : UcBeatEntries;
    if (held_q) begin
      avail = int'(held_entries_q);
    end

    reach = '0;
    older_ends = 1'b1;
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      present[entry] = (entry < avail) && older_ends;
      cum[entry] = reach + cum_t'(beat_entries[entry].count);
      if (entry == 0) begin
        cum[entry] = cum[entry] - cum_t'(done_q);
      end
      ends[entry] = present[entry] && (cum[entry] <= cum_t'(UcBeatSlots));
      older_ends  = ends[entry];
      if (present[entry]) begin
        reach = cum[entry];
      end
    end

    slots = (int'(reach) < UcBeatSlots) ? int'(reach) : UcBeatSlots;
    ended = 0;
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      if (ends[entry]) begin
        ended++;
      end
    end

    dlv_o = '0;
    for (int slot = 0; slot < UcBeatSlots; slot++) begin
      if (slot < slots) begin
        dlv_o.valid[slot] = 1'b1;
        dlv_o.uops[slot]     = beat_uops[slot].uop;
        dlv_o.sp_rel[slot]   = beat_uops[slot].sp_rel;
        dlv_o.sp_abs[slot]   = beat_uops[slot].sp_abs;
        dlv_o.sp_reset[slot] = beat_uops[slot].sp_reset;
        if (slot >= int'(cum[0])) begin
          dlv_o.entry[slot] = (slot >= int'(cum[1])) ? uc_beat_entry_t'(2) : uc_beat_entry_t'(1);
        end
        for (int entry = 0; entry < UcBeatEntries; entry++) begin
          if (ends[entry] && (int'(cum[entry]) == slot + 1) &&
              ((entry == 0) || (cum[entry] != cum[entry-1]))) begin
            dlv_o.entry_end[slot] = 1'b1;
          end
        end
      end
    end
    // The record of an entry comes with its first beat too, so that the
    // consumer can check the entry before its first uop moves on
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      dlv_o.entry_valid[entry] = present[entry] &&
          (ends[entry] || (entry == 0) || (cum[entry-1] < cum_t'(UcBeatSlots)));
      dlv_o.record_valid[entry] = ends[entry];
      dlv_o.records[entry] = dlv_o.entry_valid[entry] ? beat_entries[entry].record : '0;
    end
  end

  assign dlv_valid_o = (avail != 0);

  // --------------------------------------------------------------------------
  // Buffer update
  // --------------------------------------------------------------------------

  logic        [UcPackEntries-1:0] ring_live;
  logic        [UcPackEntries-1:0] ring_flushed;
  logic        [UcPackEntries-1:0] flush_first;
  int unsigned                     cut_uops       [UcPackEntries];
  int unsigned                     cut_after_pop  [UcPackEntries];
  int unsigned                     uops_after_pop;

  always_comb begin
    uops_after_pop = (int'(uop_count_q) > slots) ? int'(uop_count_q) - slots : 0;
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      cut_uops[entry] = (entry_idx_t'(entry) == entry_head_q) ? 0 :
          place_distance(uop_head_q, ring_q[entry].base);
      cut_after_pop[entry] = (cut_uops[entry] > slots) ? cut_uops[entry] - slots : 0;
    end
  end

  always_comb begin
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      ring_live[entry] = (entry_idx_t'(entry) - entry_head_q) < entry_idx_t'(entry_count_q);
    end
    if (entry_count_q == entry_total_t'(UcPackEntries)) begin
      ring_live = '1;
    end
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      ring_flushed[entry] = ring_live[entry] && flushed(ring_q[entry].record.ftq);
    end
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      flush_first[entry] = ring_flushed[entry] && ((entry_idx_t'(entry) == entry_head_q) ||
          !ring_flushed[(entry+UcPackEntries-1)%UcPackEntries]);
    end
  end

  logic pop;

  assign pop = dlv_valid_o && dlv_ready_i;

  // Counts for every outcome of the flush and the pop, formed from registers
  // so that those late inputs only select one. Without a cut of the buffer,
  // the live entries of the read stage are a prefix of its written ones.
  int unsigned stage_uops[UcReqPorts+1];
  int unsigned stage_count[UcReqPorts+1];
  int unsigned grown_uops[UcReqPorts+1];
  int unsigned popped_uops[UcReqPorts+1];
  place_t      head_after_pop;
  int unsigned cut_entries[UcPackEntries];
  int unsigned cut_entries_after_pop[UcPackEntries];

  always_comb begin
    stage_uops[0]  = 0;
    stage_count[0] = 0;
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      stage_uops[entry+1]  = 0;
      for (int lane = 0; lane < UcReadLanes; lane++) begin
        if (lanes_q[lane].entry <= uc_req_idx_t'(entry)) begin
          stage_uops[entry+1] = stage_uops[entry+1] + int'(lane_size[lane]);
        end
      end
      stage_count[entry+1] = stage_count[entry] + 1;
    end
    for (int live = 0; live <= UcReqPorts; live++) begin
      grown_uops[live]  = int'(uop_count_q) + stage_uops[live];
      popped_uops[live] = uops_after_pop + stage_uops[live];
    end
    head_after_pop = place_step(uop_head_q, uc_total_t'(slots));
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      cut_entries[entry] = int'(entry_idx_t'(entry_idx_t'(entry) - entry_head_q));
      cut_entries_after_pop[entry] = (cut_entries[entry] > ended) ? cut_entries[entry] - ended : 0;
    end
  end

  // The live entries that passed the check are a prefix of the live ones,
  // because a failed entry is the last written of its cycle
  always_comb begin
    logic [$clog2(UcReqPorts+1)-1:0] live;
    logic [$clog2(UcReqPorts+1)-1:0] passed;
    logic                            cut;

    live   = '0;
    passed = '0;
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      if (entry_live[entry]) begin
        live = ($clog2(UcReqPorts + 1))'(entry + 1);
      end
      if (entry_live[entry] && entry_ok[entry]) begin
        passed = ($clog2(UcReqPorts + 1))'(entry + 1);
      end
    end
    cut = (flush_first != '0);

    // A flush covers a tail of the buffer, because entries are in FTQ order.
    // The first covered entry is the one whose ring predecessor is not
    // covered, and the uops kept end where its uops begin.
    if (pop) begin
      uop_count_d   = uop_total_t'(popped_uops[passed]);
      entry_count_d = entry_total_t'(int'(entry_count_q) - ended + stage_count[live]);
    end else begin
      uop_count_d   = uop_total_t'(grown_uops[passed]);
      entry_count_d = entry_total_t'(int'(entry_count_q) + stage_count[live]);
    end
    if (cut) begin
      uop_count_d   = '0;
      entry_count_d = '0;
      for (int entry = 0; entry < UcPackEntries; entry++) begin
        if (flush_first[entry]) begin
          uop_count_d   = uop_total_t'(pop ? cut_after_pop[entry] : cut_uops[entry]);
          entry_count_d = entry_total_t'(pop ? cut_entries_after_pop[entry] : cut_entries[entry]);
        end
      end
    end

    uop_head_d   = uop_head_q;
    entry_head_d = entry_head_q;
    done_d       = done_q;
    if (pop) begin
      uop_head_d   = head_after_pop;
      entry_head_d = entry_head_q + entry_idx_t'(ended);
      done_d       = '0;
      for (int entry = 0; entry < UcBeatEntries; entry++) begin
        if ((entry == ended) && present[entry]) begin
          done_d = uc_total_t'(slots);
          if (entry == 0) begin
            done_d = done_d + done_q;
          end else begin
            done_d = done_d - uc_total_t'(cum[entry-1]);
          end
        end
      end
    end

    // The partly delivered entry goes when a flush covers it
    if (ring_flushed[entry_head_q+entry_idx_t'(pop?ended : 0)]) begin
      done_d = '0;
    end

    held_d = dlv_valid_o && !dlv_ready_i && !flush_all_i && !fetch_flush_i.valid;
    held_entries_d = 2'(avail);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_head_q     <= '0;
      uop_count_q    <= '0;
      entry_head_q   <= '0;
      entry_count_q  <= '0;
      done_q         <= '0;
      held_q         <= 1'b0;
      held_entries_q <= '0;
      for (int column = 0; column < Columns; column++) begin
        column_select_q[column] <= Rows'(1);
      end
      for (int entry = 0; entry < UcBeatEntries; entry++) begin
        entry_select_q[entry] <= UcPackEntries'(1) << entry;
      end
    end else begin
      uop_head_q     <= uop_head_d;
      uop_count_q    <= uop_count_d;
      entry_head_q   <= entry_head_d;
      entry_count_q  <= entry_count_d;
      done_q         <= done_d;
      held_q         <= held_d;
      held_entries_q <= held_entries_d;
      for (int column = 0; column < Columns; column++) begin
        column_select_q[column] <= Rows'(1) << row_from(uop_head_d.index, column_t'(column));
      end
      for (int entry = 0; entry < UcBeatEntries; entry++) begin
        entry_select_q[entry] <= UcPackEntries'(1) << (entry_head_d + entry_idx_t'(entry));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer write
  // --------------------------------------------------------------------------

  // Each lane is turned by the column of its first place, so that its slot
  // for every column is known, and each column then writes the row its slot
  // falls in. Lanes cover disjoint places, so at most one writes a place. A
  // flush that cuts the buffer also covers every entry of the read stage, so
  // uops written for a flushed entry lie beyond the count.
  pack_slot_t [UcReadLanes-1:0][Columns-1:0] lane_turned;
  logic       [UcReadLanes-1:0][Columns-1:0] column_write;
  row_t       [UcReadLanes-1:0][Columns-1:0] column_row;
  logic       [Rows-1:0][Columns-1:0][UcReadLanes-1:0] place_write;
  pack_slot_t [Rows-1:0][Columns-1:0]                  place_data;

  // First places of every offset are formed from registers, and each lane
  // takes the one of its one-hot offset
  place_t start_after[MaxOffset+1];

  always_comb begin
    for (int offset = 0; offset <= MaxOffset; offset++) begin
      start_after[offset] = place_step(uop_tail, uc_total_t'(offset));
    end
  end

  always_comb begin
    slot_idx_t                    start;
    column_t                      first;
    row_t                         first_row;
    column_t                      slot;
    pack_slot_t                   step     [Columns];

    for (int lane = 0; lane < UcReadLanes; lane++) begin
      start = '0;
      for (int offset = 0; offset <= MaxOffset; offset++) begin
        start = start | (start_after[offset].index & {SlotIdxWidth{offset_hot[lane][offset]}});
      end
      first = start[ColumnWidth-1:0];
      first_row = row_t'(start[SlotIdxWidth-1:ColumnWidth]);

      // Right rotation by the first column
      for (int column = 0; column < Columns; column++) begin
        lane_turned[lane][column] = lane_slots[lane][column];
      end
      for (int stage = 0; stage < ColumnWidth; stage++) begin
        for (int column = 0; column < Columns; column++) begin
          step[column] = first[stage] ?
              lane_turned[lane][(column+Columns-(1<<stage))%Columns] : lane_turned[lane][column];
        end
        for (int column = 0; column < Columns; column++) begin
          lane_turned[lane][column] = step[column];
        end
      end

      for (int column = 0; column < Columns; column++) begin
        slot = column_t'(column) - first;
        column_write[lane][column] = lane_open[lane] && (uc_count_t'(slot) < lane_size[lane]);
        column_row[lane][column] = (column_t'(column) < first) ? row_next(first_row) : first_row;
      end
    end

    for (int row = 0; row < Rows; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int lane = 0; lane < UcReadLanes; lane++) begin
          place_write[row][column][lane] = column_write[lane][column] &&
              (column_row[lane][column] == row_t'(row));
        end
        place_data[row][column] = '0;
        for (int lane = 0; lane < UcReadLanes; lane++) begin
          place_data[row][column] = place_data[row][column] | (lane_turned[lane][column] &
              {$bits(pack_slot_t) {place_write[row][column][lane]}});
        end
      end
    end
  end

  // Each ring entry takes the request of its distance from the tail
  pack_entry_t [   UcReqPorts-1:0]                 ring_new;
  logic        [UcPackEntries-1:0][UcReqPorts-1:0] ring_write;
  pack_entry_t [UcPackEntries-1:0]                 ring_data;

  always_comb begin
    for (int entry = 0; entry < UcReqPorts; entry++) begin
      ring_new[entry] = '{
          record: new_records[entry],
          count: entry_total[entry],
          base: place_step(uop_tail, entry_base[entry])
      };
    end
    for (int index = 0; index < UcPackEntries; index++) begin
      ring_data[index] = '0;
      for (int entry = 0; entry < UcReqPorts; entry++) begin
        ring_write[index][entry] = entries_valid_q[entry] &&
            (entry_tail + entry_idx_t'(entry) == entry_idx_t'(index));
        ring_data[index] = ring_data[index] |
            (ring_new[entry] & {$bits(pack_entry_t) {ring_write[index][entry]}});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < UcPackEntries; index++) begin
      if (ring_write[index] != '0) begin
        ring_q[index] <= ring_data[index];
      end
    end
    for (int row = 0; row < Rows; row++) begin
      for (int column = 0; column < Columns; column++) begin
        if (place_write[row][column] != '0) begin
          uops_q[row][column] <= place_data[row][column];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_INIT(RowsWhole_A, (Rows * Columns == UcPackSlots) && (Columns == UcUopsPerWay) &&
                  (SlotIdxWidth == RowWidth + ColumnWidth))
  `FLU_ASSERT_KNOWN(DlvValidKnown_A, dlv_valid_o)
  `FLU_ASSERT_KNOWN(DlvBeatKnown_A, dlv_valid_o ? dlv_o : '0)
  // The uop count is the sum of the buffered entries' counts
  int unsigned ring_uops;

  always_comb begin
    ring_uops = 0;
    for (int entry = 0; entry < UcPackEntries; entry++) begin
      if (ring_live[entry]) begin
        ring_uops = ring_uops + int'(ring_q[entry].count);
      end
    end
  end

  for (genvar column = 0; column < Columns; column++) begin : g_select_check
    `FLU_ASSERT(ColumnSelectAtHead_A,
                column_select_q[column] == (Rows'(1) << row_from(uop_head_q.index, column)))
  end
  for (genvar entry = 0; entry < UcBeatEntries; entry++) begin : g_entry_select_check
    `FLU_ASSERT(
        EntrySelectAtHead_A,
        entry_select_q[entry] == (UcPackEntries'(1) << (entry_head_q + entry_idx_t'(entry))))
  end
  for (genvar lane = 0; lane < UcReadLanes; lane++) begin : g_keep_check
    `FLU_ASSERT(KeptPrefix_A,
                lane_open[lane] |-> ((keep[lane] & (keep[lane] + 1'b1)) == '0))
    `FLU_ASSERT(KeptWithinRecord_A, lane_open[lane] |-> (lane_size[lane] <= lane_full[lane]))
  end
  for (genvar row = 0; row < Rows; row++) begin : g_write_check
    for (genvar column = 0; column < Columns; column++) begin : g_column
      `FLU_ASSERT(OneLanePerPlace_A, $onehot0(place_write[row][column]))
    end
  end
  `FLU_ASSERT(CountMatchesEntries_A,
              (entry_count_q != '0) |-> (int'(uop_count_q) + int'(done_q) == ring_uops))
  `FLU_ASSERT(UopsNoOverflow_A, int'(uop_count_q) + int'(inflight_uops) <= UcPackSlots)
  `FLU_ASSERT(EntriesNoOverflow_A, int'(entry_count_q) + int'(inflight_entries) <= UcPackEntries)
  `FLU_ASSERT(
      DlvStable_A,
      dlv_valid_o && !dlv_ready_i && !flush_all_i && !fetch_flush_i.valid |=> dlv_valid_o && $stable
      (dlv_o))
  `FLU_ASSERT(ValidContiguous_A, dlv_valid_o |-> ((dlv_o.valid & (dlv_o.valid + 1'b1)) == '0))
  `FLU_ASSERT(RecordsContiguous_A,
              dlv_valid_o |-> ((dlv_o.record_valid & (dlv_o.record_valid + 1'b1)) == '0))
  `FLU_ASSERT(BeatNotEmpty_A, dlv_valid_o |-> ((dlv_o.valid != '0) || (dlv_o.record_valid != '0)))
  `FLU_ASSERT(RecordsWithEntries_A,
              dlv_valid_o |-> ((dlv_o.record_valid & ~dlv_o.entry_valid) == '0))

endmodule

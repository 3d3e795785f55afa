-- ============================================================================
-- fetch_pipeline.m
-- Cycle model of I-cache read to uop-cache commit
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  WAYS        : 2;
  LINES       : 2;
  BUFFERS     : 2;
  UOP_WAYS    : 2;
  SEQUENCES   : 2;
  MAX_VERSION : 1;

type
  WayId     : 0..WAYS-1;
  LineId    : 0..LINES-1;
  BufferId  : 0..BUFFERS-1;
  UopWayId  : 0..UOP_WAYS-1;
  Sequence  : 0..SEQUENCES-1;
  Version   : 0..MAX_VERSION;
  Argument  : 0..1;

  -- Cycle inputs
  FetchInput : 0..LINES;            -- LINES: no new window
  FillInput  : 0..BUFFERS*WAYS;     -- 0: no buffer completes
  EventKind  : enum { EVENT_NONE, EVENT_WRITE, EVENT_INVALIDATE,
                      EVENT_FENCE_I, EVENT_SFENCE, EVENT_REDIRECT };

  CacheWay : record
    valid   : boolean;
    line    : LineId;
    version : Version;
  end;

  MissBuffer : record
    busy    : boolean;
    line    : LineId;
    version : Version;
    killed  : boolean;
  end;

  -- Window after tag read, before the data macro read
  TagStage : record
    valid    : boolean;
    sequence : Sequence;
    line     : LineId;
    hit      : array[WayId] of boolean;
  end;

  -- Window after the data read, from predecode to fusion
  WindowStage : record
    valid    : boolean;
    sequence : Sequence;
    line     : LineId;
    cached   : boolean;
    way      : WayId;
    version  : Version;
    marked   : boolean;
  end;

  FillBuffer : record
    valid   : boolean;
    line    : LineId;
    way     : WayId;
    version : Version;
    epoch   : boolean;
  end;

  UopWay : record
    valid   : boolean;
    line    : LineId;
    way     : WayId;
    version : Version;
    epoch   : boolean;
  end;

  -- Uop-cache look-ahead: hint after the tag compare, data after the bank read
  LookAhead : record
    valid        : boolean;
    line         : LineId;
    hinted       : boolean;
    uop_way      : UopWayId;
    data_valid   : boolean;
    data_line    : LineId;
    data_version : Version;
  end;

  FetchState : enum { FETCH_RUN, FETCH_WAIT, FETCH_RETRY };

  Fetch : record
    state         : FetchState;
    next_sequence : Sequence;
    sequence      : Sequence;
    line          : LineId;
    buffer        : BufferId;
  end;

var
  memory_version  : array[LineId] of Version;
  ordered_version : array[LineId] of Version;
  epoch           : boolean;
  icache          : array[WayId] of CacheWay;
  buffers         : array[BufferId] of MissBuffer;
  fetch           : Fetch;
  tag_stage       : TagStage;
  decode          : WindowStage;
  fill            : FillBuffer;
  uop_cache       : array[UopWayId] of UopWay;
  last_uop_way    : UopWayId;
  lookup          : LookAhead;
  lookup_data     : LookAhead;
  expected        : Sequence;
  inval_pending   : boolean;
  inval_line      : LineId;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

procedure clear_window(var stage: WindowStage);
begin
  stage.valid := false;
  undefine stage.sequence;
  undefine stage.line;
  undefine stage.cached;
  undefine stage.way;
  undefine stage.version;
  undefine stage.marked;
end;

procedure clear_tag_stage(var stage: TagStage);
begin
  stage.valid := false;
  undefine stage.sequence;
  undefine stage.line;
  undefine stage.hit;
end;

procedure clear_look_ahead(var stage: LookAhead);
begin
  stage.valid := false;
  undefine stage.line;
  undefine stage.hinted;
  undefine stage.uop_way;
  undefine stage.data_valid;
  undefine stage.data_line;
  undefine stage.data_version;
end;

procedure clear_fill(var entry: FillBuffer);
begin
  entry.valid := false;
  undefine entry.line;
  undefine entry.way;
  undefine entry.version;
  undefine entry.epoch;
end;

procedure clear_uop_way(var entry: UopWay);
begin
  entry.valid := false;
  undefine entry.line;
  undefine entry.way;
  undefine entry.version;
  undefine entry.epoch;
end;

procedure clear_cache_way(var entry: CacheWay);
begin
  entry.valid := false;
  undefine entry.line;
  undefine entry.version;
end;

procedure clear_buffer(var entry: MissBuffer);
begin
  entry.busy := false;
  undefine entry.line;
  undefine entry.version;
  undefine entry.killed;
end;

-- A killed buffer only waits for its last beat, so its line is dropped
procedure kill(var entry: MissBuffer);
begin
  entry.killed := true;
  undefine entry.line;
  undefine entry.version;
end;

procedure fetch_run(next: Sequence);
begin
  fetch.state := FETCH_RUN;
  fetch.next_sequence := next;
  undefine fetch.sequence;
  undefine fetch.line;
  undefine fetch.buffer;
end;

function holds(way: WayId; line: LineId; version: Version): boolean;
begin
  return icache[way].valid & icache[way].line = line & icache[way].version = version;
end;

-- ----------------------------------------------------------------------------
-- Version normalization
-- ----------------------------------------------------------------------------

-- Only the order of versions matters, so the oldest live version of a line is
-- shifted to zero after every cycle.
procedure normalize(line: LineId);
var
  low: Version;
begin
  low := ordered_version[line];
  for w: WayId do
    if icache[w].valid then
      if icache[w].line = line & icache[w].version < low then
        low := icache[w].version;
      end;
    end;
  end;
  for b: BufferId do
    if buffers[b].busy & !buffers[b].killed then
      if buffers[b].line = line & buffers[b].version < low then
        low := buffers[b].version;
      end;
    end;
  end;
  if decode.valid & !decode.marked then
    if decode.line = line & decode.version < low then
      low := decode.version;
    end;
  end;
  if fill.valid then
    if fill.line = line & fill.version < low then
      low := fill.version;
    end;
  end;
  for u: UopWayId do
    if uop_cache[u].valid then
      if uop_cache[u].line = line & uop_cache[u].version < low then
        low := uop_cache[u].version;
      end;
    end;
  end;
  if lookup_data.valid then
    if lookup_data.data_valid then
      if lookup_data.data_line = line & lookup_data.data_version < low then
        low := lookup_data.data_version;
      end;
    end;
  end;

  if low > 0 then
    memory_version[line] := memory_version[line] - low;
    ordered_version[line] := ordered_version[line] - low;
    for w: WayId do
      if icache[w].valid then
        if icache[w].line = line then
          icache[w].version := icache[w].version - low;
        end;
      end;
    end;
    for b: BufferId do
      if buffers[b].busy & !buffers[b].killed then
        if buffers[b].line = line then
          buffers[b].version := buffers[b].version - low;
        end;
      end;
    end;
    if decode.valid & !decode.marked then
      if decode.line = line then
        decode.version := decode.version - low;
      end;
    end;
    if fill.valid then
      if fill.line = line then
        fill.version := fill.version - low;
      end;
    end;
    for u: UopWayId do
      if uop_cache[u].valid then
        if uop_cache[u].line = line then
          uop_cache[u].version := uop_cache[u].version - low;
        end;
      end;
    end;
    if lookup_data.valid then
      if lookup_data.data_valid then
        if lookup_data.data_line = line then
          lookup_data.data_version := lookup_data.data_version - low;
        end;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  for l: LineId do
    memory_version[l] := 0;
    ordered_version[l] := 0;
  end;
  epoch := false;
  for w: WayId do
    clear_cache_way(icache[w]);
  end;
  for b: BufferId do
    clear_buffer(buffers[b]);
  end;
  fetch_run(0);
  clear_tag_stage(tag_stage);
  clear_window(decode);
  clear_fill(fill);
  for u: UopWayId do
    clear_uop_way(uop_cache[u]);
  end;
  last_uop_way := 0;
  clear_look_ahead(lookup);
  clear_look_ahead(lookup_data);
  expected := 0;
  inval_pending := false;
  undefine inval_line;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- Inputs of the cycle: a new window (line, or none), a miss buffer completing
-- both beats with its victim way, and one outside event. The fill buffer
-- commits in the cycle after it is loaded. A line invalidation is accepted
-- in its transfer cycle and applied in the next one, as the I-cache's input
-- register does, so its order holds from the transfer and its clears,
-- broadcasts and kills come one cycle later.
ruleset fetch_input: FetchInput; fill_input: FillInput; kind: EventKind;
        argument: Argument do
  rule "cycle"
    (fetch_input < LINES -> fetch.state = FETCH_RUN)
    & (fill_input > 0 -> buffers[(fill_input - 1) / WAYS].busy)
    & ((kind = EVENT_NONE | kind = EVENT_FENCE_I | kind = EVENT_SFENCE
        | kind = EVENT_REDIRECT) -> argument = 0)
    & (kind = EVENT_WRITE -> memory_version[argument] < MAX_VERSION)
    -- one broadcast per cycle: a completing buffer holds off the invalidation
    & (fill_input > 0 -> !inval_pending)
  ==>
  var
    fence        : boolean;
    flush        : boolean;
    completing   : boolean;
    done_buffer  : BufferId;
    victim       : WayId;
    installing   : boolean;
    strobe       : array[WayId] of boolean;
    applying     : boolean;
    fill_match   : boolean;
    decode_match : boolean;
    missed       : boolean;
    miss_buffer  : BufferId;
    miss_found   : boolean;
    hit_found    : boolean;
    hit_way      : WayId;
    fill_free    : boolean;
    load_fill    : boolean;
    commit       : boolean;
    commit_done  : boolean;
    commit_held  : boolean;
    target       : UopWayId;
    target_found : boolean;
    uop_written  : array[UopWayId] of boolean;
    next_tag     : TagStage;
    next_decode  : WindowStage;
    next_fill    : FillBuffer;
    next_lookup  : LookAhead;
    next_lookup_data : LookAhead;
    bypass       : boolean;
    replay       : boolean;
  begin
    commit := fill.valid;
    applying := inval_pending;
    fence := kind = EVENT_FENCE_I;
    flush := fence | kind = EVENT_SFENCE | kind = EVENT_REDIRECT;

    -- Buffer completion and install
    completing := fill_input > 0;
    installing := false;
    if completing then
      done_buffer := (fill_input - 1) / WAYS;
      victim := (fill_input - 1) % WAYS;
      installing := !buffers[done_buffer].killed & !fence;
    end;

    -- Broadcast strobes of this cycle
    for w: WayId do
      strobe[w] := false;
    end;
    if installing then
      strobe[victim] := true;
    end;
    if applying then
      for w: WayId do
        if icache[w].valid then
          if icache[w].line = inval_line then
            strobe[w] := true;
          end;
        end;
      end;
    end;
    fill_match := false;
    if fill.valid then
      fill_match := strobe[fill.way];
    end;
    decode_match := false;
    if decode.valid & !decode.marked then
      if decode.cached then
        decode_match := strobe[decode.way];
      end;
    end;

    -- Kills by the line invalidation applied in this cycle
    if applying then
      for b: BufferId do
        if buffers[b].busy then
          if !buffers[b].killed & buffers[b].line = inval_line then
            kill(buffers[b]);
          end;
        end;
      end;
    end;
    if fence then
      for b: BufferId do
        if buffers[b].busy then
          kill(buffers[b]);
        end;
      end;
    end;

    -- Delivery to rename
    load_fill := false;
    if decode.valid & !flush then
      assert decode.sequence = expected "window delivered out of order";
      expected := (expected + 1) % SEQUENCES;
      if !decode.marked then
        load_fill := decode.cached & !decode_match;
      end;
    end;

    -- Fill-buffer commit
    commit_done := false;
    commit_held := false;
    for u: UopWayId do
      uop_written[u] := false;
    end;
    if commit & !fill_match & !fence & kind != EVENT_SFENCE then
      assert holds(fill.way, fill.line, fill.version)
        "commit of a window whose I-cache way changed";
      assert fill.epoch = epoch "commit of a window from an older translation";
      target_found := false;
      for u: UopWayId do
        if uop_cache[u].valid & !target_found then
          if uop_cache[u].line = fill.line then
            target := u;
            target_found := true;
          end;
        end;
      end;
      if !target_found then
        target := (last_uop_way + 1) % UOP_WAYS;
      end;
      commit_done := true;

      -- a delivery read of the same way bank has priority, the commit waits
      if lookup.valid & !flush then
        if lookup.hinted then
          if lookup.uop_way = target then
            commit_done := false;
            commit_held := true;
          end;
        end;
      end;
    end;

    -- Fill-buffer load when it is empty or emptied in this cycle
    fill_free := !fill.valid | commit_done | fill_match;
    load_fill := load_fill & fill_free;

    -- Uop-cache look-ahead: delivery check against the current tags. A way
    -- broadcast in this cycle fails the check, because the invalidation
    -- accepted in the last cycle clears it only now.
    if lookup_data.valid & !flush then
      if lookup_data.hinted then
        if uop_cache[lookup_data.uop_way].valid
           & !strobe[uop_cache[lookup_data.uop_way].way] then
          if uop_cache[lookup_data.uop_way].line = lookup_data.line then
            assert lookup_data.data_valid & lookup_data.data_line = lookup_data.line
              "uop-cache delivery returns another window";
            assert lookup_data.data_version >= ordered_version[lookup_data.line]
              "uop-cache delivery returns bytes older than an accepted invalidation";
          end;
        end;
      end;
    end;
    clear_look_ahead(next_lookup_data);
    if lookup.valid & !flush then
      next_lookup_data := lookup;
      next_lookup_data.data_valid := false;
      if lookup.hinted then
        -- bank read of the hinted way
        if uop_cache[lookup.uop_way].valid
           & !(commit_done & target = lookup.uop_way) then
          next_lookup_data.data_valid := true;
          next_lookup_data.data_line := uop_cache[lookup.uop_way].line;
          next_lookup_data.data_version := uop_cache[lookup.uop_way].version;
        end;
      end;
    end;

    -- Data read and way select
    missed := false;
    replay := false;
    clear_window(next_decode);
    if tag_stage.valid & !flush then
      hit_found := false;
      for w: WayId do
        if tag_stage.hit[w] & !strobe[w] then
          hit_found := true;
          hit_way := w;
        end;
      end;
      if hit_found then
        assert icache[hit_way].valid & icache[hit_way].line = tag_stage.line
          "data read from a way holding another line";
        assert icache[hit_way].version >= ordered_version[tag_stage.line]
          "fetch returns bytes older than an accepted invalidation";
        next_decode.valid := true;
        next_decode.sequence := tag_stage.sequence;
        next_decode.line := tag_stage.line;
        next_decode.cached := true;
        next_decode.way := hit_way;
        next_decode.version := icache[hit_way].version;
        next_decode.marked := false;
      else
        missed := true;
      end;
    end;

    -- Miss: merge with a live buffer of the line or allocate a free one. A
    -- miss on the line being installed in this cycle replays instead, because
    -- the buffer holding it is freed at the end of the cycle.
    if missed & installing then
      if buffers[done_buffer].line = tag_stage.line then
        missed := false;
        fetch.state := FETCH_RETRY;
        fetch.sequence := tag_stage.sequence;
        fetch.line := tag_stage.line;
        undefine fetch.next_sequence;
        undefine fetch.buffer;
        replay := true;
      end;
    end;
    if missed then
      miss_found := false;
      for b: BufferId do
        if buffers[b].busy & !miss_found then
          if !buffers[b].killed & buffers[b].line = tag_stage.line
             & !(completing & done_buffer = b) then
            miss_buffer := b;
            miss_found := true;
          end;
        end;
      end;
      for b: BufferId do
        if !buffers[b].busy & !miss_found then
          buffers[b].busy := true;
          buffers[b].line := tag_stage.line;
          buffers[b].version := memory_version[tag_stage.line];
          buffers[b].killed := false;
          miss_buffer := b;
          miss_found := true;
        end;
      end;
      fetch.sequence := tag_stage.sequence;
      fetch.line := tag_stage.line;
      undefine fetch.next_sequence;
      if miss_found then
        fetch.state := FETCH_WAIT;
        fetch.buffer := miss_buffer;
      else
        fetch.state := FETCH_RETRY;
      end;
    end;

    -- Tag read of a new window, retry, or bytes from the buffer. The read sees
    -- the tag written by an install in the same cycle.
    clear_tag_stage(next_tag);
    clear_look_ahead(next_lookup);
    bypass := false;
    if flush then
      fetch_run(0);
      expected := 0;
    elsif !missed & !replay then
      if fetch.state = FETCH_RUN & fetch_input < LINES then
        next_tag.valid := true;
        next_tag.sequence := fetch.next_sequence;
        next_tag.line := fetch_input;
        for w: WayId do
          next_tag.hit[w] := icache[w].valid & !strobe[w];
          if next_tag.hit[w] then
            next_tag.hit[w] := icache[w].line = fetch_input;
          end;
          if installing & victim = w then
            next_tag.hit[w] := buffers[done_buffer].line = fetch_input;
          end;
        end;
        fetch.next_sequence := (fetch.next_sequence + 1) % SEQUENCES;

        -- look-ahead tag compare gives only a hint
        next_lookup.valid := true;
        next_lookup.line := fetch_input;
        next_lookup.hinted := false;
        for u: UopWayId do
          if uop_cache[u].valid then
            if uop_cache[u].line = fetch_input then
              next_lookup.hinted := true;
              next_lookup.uop_way := u;
            end;
          end;
        end;
      elsif fetch.state = FETCH_RETRY & fetch_input = LINES then
        next_tag.valid := true;
        next_tag.sequence := fetch.sequence;
        next_tag.line := fetch.line;
        for w: WayId do
          next_tag.hit[w] := icache[w].valid & !strobe[w];
          if next_tag.hit[w] then
            next_tag.hit[w] := icache[w].line = fetch.line;
          end;
          if installing & victim = w then
            next_tag.hit[w] := buffers[done_buffer].line = fetch.line;
          end;
        end;
        fetch_run((fetch.sequence + 1) % SEQUENCES);
      elsif fetch.state = FETCH_WAIT then
        if buffers[fetch.buffer].killed then
          fetch.state := FETCH_RETRY;
          undefine fetch.buffer;
        elsif completing & done_buffer = fetch.buffer then
          assert buffers[fetch.buffer].version >= ordered_version[fetch.line]
            "fetch returns bytes older than an accepted invalidation";
          assert !next_decode.valid "buffer bytes meet a window in decode";
          next_decode.valid := true;
          next_decode.sequence := fetch.sequence;
          next_decode.line := fetch.line;
          next_decode.cached := false;
          next_decode.version := buffers[fetch.buffer].version;
          next_decode.marked := true;
          fetch_run((fetch.sequence + 1) % SEQUENCES);
          bypass := true;
        end;
      end;
    end;

    -- I-cache update
    if installing then
      assert !(exists w: WayId do
                 w != victim & icache[w].valid & icache[w].line = buffers[done_buffer].line
               end) "line installed twice in one set";
      icache[victim].valid := true;
      icache[victim].line := buffers[done_buffer].line;
      icache[victim].version := buffers[done_buffer].version;
    end;
    if applying then
      for w: WayId do
        if strobe[w] then
          clear_cache_way(icache[w]);
        end;
      end;
    end;
    if fence then
      for w: WayId do
        clear_cache_way(icache[w]);
      end;
    end;
    if completing then
      clear_buffer(buffers[done_buffer]);
    end;

    -- Uop-cache update: clears on the old tags, then the commit
    for u: UopWayId do
      if uop_cache[u].valid then
        if strobe[uop_cache[u].way] then
          clear_uop_way(uop_cache[u]);
        end;
      end;
    end;
    if fence | kind = EVENT_SFENCE then
      for u: UopWayId do
        clear_uop_way(uop_cache[u]);
      end;
    end;
    if commit_done then
      uop_cache[target].valid := true;
      uop_cache[target].line := fill.line;
      uop_cache[target].way := fill.way;
      uop_cache[target].version := fill.version;
      uop_cache[target].epoch := fill.epoch;
      last_uop_way := target;
    end;

    -- Fill buffer
    clear_fill(next_fill);
    if load_fill then
      next_fill.valid := true;
      next_fill.line := decode.line;
      next_fill.way := decode.way;
      next_fill.version := decode.version;
      next_fill.epoch := epoch;
    elsif fill.valid & (!commit | commit_held) & !fill_match & !fence
          & kind != EVENT_SFENCE then
      next_fill := fill;
    end;

    -- Memory and ordering
    if kind = EVENT_WRITE then
      memory_version[argument] := memory_version[argument] + 1;
    end;
    if kind = EVENT_INVALIDATE then
      ordered_version[argument] := memory_version[argument];
    end;
    if fence then
      for l: LineId do
        ordered_version[l] := memory_version[l];
      end;
    end;
    if kind = EVENT_SFENCE then
      epoch := !epoch;
    end;

    -- Registers
    if kind = EVENT_INVALIDATE then
      inval_pending := true;
      inval_line := argument;
    else
      inval_pending := false;
      undefine inval_line;
    end;
    tag_stage := next_tag;
    decode := next_decode;
    if decode.valid & decode.marked then
      undefine decode.line;
      undefine decode.cached;
      undefine decode.way;
      undefine decode.version;
    end;
    fill := next_fill;
    lookup := next_lookup;
    lookup_data := next_lookup_data;

    for l: LineId do
      normalize(l);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- The line of an invalidation accepted in the last cycle is cleared in the
-- next one, so its ways are excused for that cycle
function pending(line: LineId): boolean;
begin
  return inval_pending & inval_line = line;
end;

invariant "I-cache holds no bytes older than an accepted invalidation"
  forall w: WayId do
    (icache[w].valid & !pending(icache[w].line))
      -> icache[w].version >= ordered_version[icache[w].line]
  end;

invariant "uop cache holds no bytes older than an accepted invalidation"
  forall u: UopWayId do
    (uop_cache[u].valid & !pending(uop_cache[u].line))
      -> uop_cache[u].version >= ordered_version[uop_cache[u].line]
  end;

invariant "uop cache is inclusive of the I-cache"
  forall u: UopWayId do
    uop_cache[u].valid -> holds(uop_cache[u].way, uop_cache[u].line, uop_cache[u].version)
  end;

invariant "uop cache holds no window from an older translation"
  forall u: UopWayId do
    uop_cache[u].valid -> uop_cache[u].epoch = epoch
  end;

invariant "fill buffer references a way holding its line"
  fill.valid -> (holds(fill.way, fill.line, fill.version) & fill.epoch = epoch);

invariant "unmarked window in decode references a way holding its line"
  (decode.valid & !decode.marked) ->
    (decode.cached & holds(decode.way, decode.line, decode.version));

invariant "one way per line"
  forall w: WayId do forall o: WayId do
    (w != o & icache[w].valid & icache[o].valid) -> icache[w].line != icache[o].line
  end end;

invariant "one uop way per window"
  forall u: UopWayId do forall o: UopWayId do
    (u != o & uop_cache[u].valid & uop_cache[o].valid) -> uop_cache[u].line != uop_cache[o].line
  end end;

liveness "a missing window is fetched again"
  fetch.state = FETCH_RUN;

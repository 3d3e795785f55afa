-- ============================================================================
-- icache_protocol.m
-- I-cache, miss buffer and uop-cache invalidation messages
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  WAYS        : 2;
  LINES       : 2;
  BUFFERS     : 2;
  UOP_WAYS    : 2;
  MAX_VERSION : 2;

type
  WayId    : scalarset(WAYS);
  LineId   : scalarset(LINES);
  BufferId : scalarset(BUFFERS);
  UopWayId : scalarset(UOP_WAYS);
  Version  : 0..MAX_VERSION;
  BeatCount: 0..2;

  -- Bytes of one line as a window read them
  Source : record
    line    : LineId;
    version : Version;
    cached  : boolean;
    way     : WayId;
  end;

  CacheWay : record
    valid   : boolean;
    line    : LineId;
    version : Version;
  end;

  MissBuffer : record
    busy            : boolean;
    line            : LineId;
    request_version : Version;
    beats           : BeatCount;
    data_version    : Version;
    killed          : boolean;
  end;

  FetchState : enum { FETCH_IDLE, FETCH_READ_PREV, FETCH_READ_MAIN,
                      FETCH_WAIT_PREV, FETCH_WAIT_MAIN, FETCH_DONE };

  -- Window being fetched, then in flight to the fill buffer once done
  Fetch : record
    state  : FetchState;
    line   : LineId;
    carry  : boolean;
    buffer : BufferId;
    prev   : Source;
    main   : Source;
    marked : boolean;
  end;

  UopWay : record
    valid : boolean;
    carry : boolean;
    prev  : Source;
    main  : Source;
  end;

var
  memory_version : array[LineId] of Version;
  ordered_version: array[LineId] of Version;
  invalidate_due : array[LineId] of boolean;
  icache         : array[WayId] of CacheWay;
  buffers        : array[BufferId] of MissBuffer;
  fetch          : Fetch;
  fill           : UopWay;
  uop_cache      : array[UopWayId] of UopWay;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function other_line(line: LineId): LineId;
begin
  for l: LineId do
    if l != line then
      return l;
    end;
  end;
  error "one line only";
  return line;
end;

function fetch_part_line(): LineId;
begin
  if fetch.state = FETCH_READ_PREV | fetch.state = FETCH_WAIT_PREV then
    return other_line(fetch.line);
  end;
  return fetch.line;
end;

function source_uses_way(source: Source; way: WayId): boolean;
begin
  return source.cached & source.way = way;
end;

function source_holds(source: Source): boolean;
begin
  return source.cached
       & icache[source.way].valid
       & icache[source.way].line = source.line
       & icache[source.way].version = source.version;
end;

procedure clear_uop_way(var entry: UopWay);
begin
  entry.valid := false;
  undefine entry.carry;
  undefine entry.prev;
  undefine entry.main;
end;

procedure clear_buffer(var buffer: MissBuffer);
begin
  buffer.busy := false;
  undefine buffer.line;
  undefine buffer.request_version;
  undefine buffer.beats;
  undefine buffer.data_version;
  undefine buffer.killed;
end;

procedure clear_cache_way(var entry: CacheWay);
begin
  entry.valid := false;
  undefine entry.line;
  undefine entry.version;
end;

procedure fetch_idle();
begin
  fetch.state := FETCH_IDLE;
  undefine fetch.line;
  undefine fetch.carry;
  undefine fetch.buffer;
  undefine fetch.prev;
  undefine fetch.main;
  undefine fetch.marked;
end;

-- A redirect restarts the window from its first part
procedure fetch_restart();
begin
  if fetch.state != FETCH_IDLE then
    if fetch.carry then
      fetch.state := FETCH_READ_PREV;
    else
      fetch.state := FETCH_READ_MAIN;
    end;
    undefine fetch.buffer;
    undefine fetch.prev;
    undefine fetch.main;
    fetch.marked := false;
  end;
end;

-- Record the bytes of the part being fetched and move on
procedure fetch_take(source: Source);
begin
  assert source.version >= ordered_version[source.line]
    "fetch returns bytes older than an accepted invalidation";
  if fetch.state = FETCH_READ_PREV | fetch.state = FETCH_WAIT_PREV then
    fetch.prev := source;
    fetch.state := FETCH_READ_MAIN;
  else
    fetch.main := source;
    fetch.state := FETCH_DONE;
  end;
  undefine fetch.buffer;
  if !source.cached then
    fetch.marked := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Broadcast of an I-cache (set, way) to the uop cache
-- ----------------------------------------------------------------------------

procedure broadcast(way: WayId);
begin
  for u: UopWayId do
    if uop_cache[u].valid then
      if source_uses_way(uop_cache[u].main, way)
         | (uop_cache[u].carry & source_uses_way(uop_cache[u].prev, way)) then
        clear_uop_way(uop_cache[u]);
      end;
    end;
  end;

  if fill.valid then
    if source_uses_way(fill.main, way)
       | (fill.carry & source_uses_way(fill.prev, way)) then
      clear_uop_way(fill);
    end;
  end;

  if fetch.state = FETCH_READ_MAIN | fetch.state = FETCH_WAIT_MAIN then
    if fetch.carry then
      if source_uses_way(fetch.prev, way) then
        fetch.marked := true;
      end;
    end;
  end;
  if fetch.state = FETCH_DONE then
    if source_uses_way(fetch.main, way)
       | (fetch.carry & source_uses_way(fetch.prev, way)) then
      fetch.marked := true;
    end;
  end;
end;

procedure invalidate_way(way: WayId);
begin
  clear_cache_way(icache[way]);
  broadcast(way);
end;

-- Kill a busy buffer: its data is neither installed nor used
procedure kill_buffer(b: BufferId);
begin
  buffers[b].killed := true;
  if (fetch.state = FETCH_WAIT_PREV | fetch.state = FETCH_WAIT_MAIN)
     & fetch.buffer = b then
    if fetch.state = FETCH_WAIT_PREV then
      fetch.state := FETCH_READ_PREV;
    else
      fetch.state := FETCH_READ_MAIN;
    end;
    undefine fetch.buffer;
  end;
end;

-- ----------------------------------------------------------------------------
-- Version normalization
-- ----------------------------------------------------------------------------

-- Only the order of versions matters, so every version of a line is shifted
-- down until the oldest live one is zero. Code writes can then go on forever.
procedure shift_source(var source: Source; line: LineId; amount: Version);
begin
  if source.line = line then
    source.version := source.version - amount;
  end;
end;

procedure normalize(line: LineId);
var
  low: Version;
begin
  low := ordered_version[line];
  for w: WayId do
    if icache[w].valid & icache[w].line = line & icache[w].version < low then
      low := icache[w].version;
    end;
  end;
  for b: BufferId do
    if buffers[b].busy & buffers[b].line = line then
      if buffers[b].request_version < low then
        low := buffers[b].request_version;
      end;
      if buffers[b].beats > 0 & buffers[b].data_version < low then
        low := buffers[b].data_version;
      end;
    end;
  end;
  if fetch.state != FETCH_IDLE then
    if !isundefined(fetch.prev.line) then
      if fetch.prev.line = line & fetch.prev.version < low then
        low := fetch.prev.version;
      end;
    end;
    if !isundefined(fetch.main.line) then
      if fetch.main.line = line & fetch.main.version < low then
        low := fetch.main.version;
      end;
    end;
  end;
  if fill.valid then
    if fill.main.line = line & fill.main.version < low then
      low := fill.main.version;
    end;
    if fill.carry then
      if fill.prev.line = line & fill.prev.version < low then
        low := fill.prev.version;
      end;
    end;
  end;
  for u: UopWayId do
    if uop_cache[u].valid then
      if uop_cache[u].main.line = line & uop_cache[u].main.version < low then
        low := uop_cache[u].main.version;
      end;
      if uop_cache[u].carry then
        if uop_cache[u].prev.line = line & uop_cache[u].prev.version < low then
          low := uop_cache[u].prev.version;
        end;
      end;
    end;
  end;

  if low > 0 then
    memory_version[line] := memory_version[line] - low;
    ordered_version[line] := ordered_version[line] - low;
    for w: WayId do
      if icache[w].valid & icache[w].line = line then
        icache[w].version := icache[w].version - low;
      end;
    end;
    for b: BufferId do
      if buffers[b].busy & buffers[b].line = line then
        buffers[b].request_version := buffers[b].request_version - low;
        if buffers[b].beats > 0 then
          buffers[b].data_version := buffers[b].data_version - low;
        end;
      end;
    end;
    if fetch.state != FETCH_IDLE then
      if !isundefined(fetch.prev.line) then
        shift_source(fetch.prev, line, low);
      end;
      if !isundefined(fetch.main.line) then
        shift_source(fetch.main, line, low);
      end;
    end;
    if fill.valid then
      shift_source(fill.main, line, low);
      if fill.carry then
        shift_source(fill.prev, line, low);
      end;
    end;
    for u: UopWayId do
      if uop_cache[u].valid then
        shift_source(uop_cache[u].main, line, low);
        if uop_cache[u].carry then
          shift_source(uop_cache[u].prev, line, low);
        end;
      end;
    end;
  end;
end;

procedure normalize_all();
begin
  for l: LineId do
    normalize(l);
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
    invalidate_due[l] := false;
  end;
  for w: WayId do
    clear_cache_way(icache[w]);
  end;
  for b: BufferId do
    clear_buffer(buffers[b]);
  end;
  fetch_idle();
  clear_uop_way(fill);
  for u: UopWayId do
    clear_uop_way(uop_cache[u]);
  end;
end;

-- ----------------------------------------------------------------------------
-- Fetch
-- ----------------------------------------------------------------------------

ruleset l: LineId; carry: boolean do
  rule "fetch starts a window"
    fetch.state = FETCH_IDLE
  ==>
  begin
    fetch.line := l;
    fetch.carry := carry;
    fetch.marked := false;
    if carry then
      fetch.state := FETCH_READ_PREV;
    else
      fetch.state := FETCH_READ_MAIN;
    end;
  end;
end;

ruleset w: WayId do
  rule "fetch read hits"
    (fetch.state = FETCH_READ_PREV | fetch.state = FETCH_READ_MAIN)
    & icache[w].valid & icache[w].line = fetch_part_line()
  ==>
  var
    source: Source;
  begin
    source.line := icache[w].line;
    source.version := icache[w].version;
    source.cached := true;
    source.way := w;
    fetch_take(source);
  end;
end;

ruleset b: BufferId do
  rule "fetch read misses and merges with a busy buffer"
    (fetch.state = FETCH_READ_PREV | fetch.state = FETCH_READ_MAIN)
    & !(exists w: WayId do icache[w].valid & icache[w].line = fetch_part_line() end)
    & buffers[b].busy & !buffers[b].killed
    & buffers[b].line = fetch_part_line()
  ==>
  begin
    fetch.buffer := b;
    if fetch.state = FETCH_READ_PREV then
      fetch.state := FETCH_WAIT_PREV;
    else
      fetch.state := FETCH_WAIT_MAIN;
    end;
  end;

  rule "fetch read misses and allocates a buffer"
    (fetch.state = FETCH_READ_PREV | fetch.state = FETCH_READ_MAIN)
    & !(exists w: WayId do icache[w].valid & icache[w].line = fetch_part_line() end)
    & !(exists o: BufferId do
          buffers[o].busy & !buffers[o].killed & buffers[o].line = fetch_part_line()
        end)
    & !buffers[b].busy
  ==>
  begin
    buffers[b].busy := true;
    buffers[b].line := fetch_part_line();
    buffers[b].request_version := memory_version[buffers[b].line];
    buffers[b].beats := 0;
    buffers[b].killed := false;
    fetch.buffer := b;
    if fetch.state = FETCH_READ_PREV then
      fetch.state := FETCH_WAIT_PREV;
    else
      fetch.state := FETCH_WAIT_MAIN;
    end;
  end;

  -- The critical half is used as soon as it arrives
  rule "fetch takes bytes from its buffer"
    (fetch.state = FETCH_WAIT_PREV | fetch.state = FETCH_WAIT_MAIN)
    & fetch.buffer = b
    & buffers[b].beats > 0
  ==>
  var
    source: Source;
  begin
    assert !buffers[b].killed "fetch waits on a killed buffer";
    source.line := buffers[b].line;
    source.version := buffers[b].data_version;
    source.cached := false;
    undefine source.way;
    fetch_take(source);
  end;
end;

-- ----------------------------------------------------------------------------
-- Prefetch and miss responses
-- ----------------------------------------------------------------------------

-- Prefetch keeps one buffer free for demand misses
ruleset l: LineId; b: BufferId do
  rule "prefetch allocates a buffer"
    !buffers[b].busy
    & (exists o: BufferId do o != b & !buffers[o].busy end)
    & !(exists w: WayId do icache[w].valid & icache[w].line = l end)
    & !(exists o: BufferId do
          buffers[o].busy & !buffers[o].killed & buffers[o].line = l
        end)
  ==>
  begin
    buffers[b].busy := true;
    buffers[b].line := l;
    buffers[b].request_version := memory_version[l];
    buffers[b].beats := 0;
    buffers[b].killed := false;
  end;
end;

-- The L2 may read the line at any time between the request and the beat
ruleset b: BufferId; v: Version do
  rule "fill beat arrives"
    buffers[b].busy & buffers[b].beats < 2
    & v >= buffers[b].request_version
    & v <= memory_version[buffers[b].line]
  ==>
  begin
    if buffers[b].beats = 0 | v < buffers[b].data_version then
      buffers[b].data_version := v;
    end;
    buffers[b].beats := buffers[b].beats + 1;
    normalize(buffers[b].line);
  end;
end;

ruleset b: BufferId do
  rule "killed buffer drains its last beat"
    buffers[b].busy & buffers[b].killed & buffers[b].beats = 2
  ==>
  begin
    clear_buffer(buffers[b]);
    normalize_all();
  end;
end;

-- Any way may be the victim, so that evictions happen at this size
ruleset b: BufferId; w: WayId do
  rule "buffer installs its line"
    buffers[b].busy & !buffers[b].killed & buffers[b].beats = 2
    & !((fetch.state = FETCH_WAIT_PREV | fetch.state = FETCH_WAIT_MAIN)
        & fetch.buffer = b)
  ==>
  var
    line: LineId;
  begin
    line := buffers[b].line;
    assert !(exists o: WayId do icache[o].valid & icache[o].line = line end)
      "line installed twice in one set";
    if icache[w].valid then
      invalidate_way(w);
    end;
    icache[w].valid := true;
    icache[w].line := line;
    icache[w].version := buffers[b].data_version;
    clear_buffer(buffers[b]);
    normalize_all();
  end;
end;

-- ----------------------------------------------------------------------------
-- Decode, fill buffer and commit
-- ----------------------------------------------------------------------------

rule "window enters the fill buffer"
  fetch.state = FETCH_DONE & !fetch.marked & !fill.valid
==>
begin
  assert fetch.main.cached & (!fetch.carry | fetch.prev.cached)
    "unmarked window without an I-cache way";
  fill.valid := true;
  fill.carry := fetch.carry;
  fill.main := fetch.main;
  if fetch.carry then
    fill.prev := fetch.prev;
  end;
  fetch_idle();
end;

rule "window leaves without a fill"
  fetch.state = FETCH_DONE
==>
begin
  fetch_idle();
  normalize_all();
end;

-- A way holding the same window is replaced, otherwise any way is the victim
ruleset u: UopWayId do
  rule "fill buffer commits"
    fill.valid
    & (  (uop_cache[u].valid
          & uop_cache[u].main.line = fill.main.line
          & uop_cache[u].carry = fill.carry)
       | !(exists o: UopWayId do
             uop_cache[o].valid
             & uop_cache[o].main.line = fill.main.line
             & uop_cache[o].carry = fill.carry
           end))
  ==>
  begin
    assert source_holds(fill.main) & (!fill.carry | source_holds(fill.prev))
      "fill buffer commits a window whose I-cache way changed";
    uop_cache[u] := fill;
    clear_uop_way(fill);
    normalize_all();
  end;
end;

-- ----------------------------------------------------------------------------
-- Invalidations, fences and redirects
-- ----------------------------------------------------------------------------

-- Code writer: memory changes, then the line invalidation follows
ruleset l: LineId do
  rule "code write"
    memory_version[l] < MAX_VERSION
  ==>
  begin
    memory_version[l] := memory_version[l] + 1;
    invalidate_due[l] := true;
  end;

  rule "line invalidation accepted"
    true
  ==>
  begin
    for w: WayId do
      if icache[w].valid & icache[w].line = l then
        invalidate_way(w);
      end;
    end;
    for b: BufferId do
      if buffers[b].busy & buffers[b].line = l & !buffers[b].killed then
        kill_buffer(b);
      end;
    end;
    ordered_version[l] := memory_version[l];
    invalidate_due[l] := false;
    normalize(l);
  end;
end;

ruleset w: WayId do
  rule "parity error invalidates a way"
    icache[w].valid
  ==>
  var
    line: LineId;
  begin
    line := icache[w].line;
    invalidate_way(w);
    normalize(line);
  end;
end;

rule "fence.i"
  true
==>
begin
  for w: WayId do
    clear_cache_way(icache[w]);
  end;
  for u: UopWayId do
    clear_uop_way(uop_cache[u]);
  end;
  clear_uop_way(fill);
  for b: BufferId do
    if buffers[b].busy & !buffers[b].killed then
      kill_buffer(b);
    end;
  end;
  fetch_restart();
  for l: LineId do
    ordered_version[l] := memory_version[l];
    invalidate_due[l] := false;
    normalize(l);
  end;
end;

rule "sfence.vma"
  true
==>
begin
  for u: UopWayId do
    clear_uop_way(uop_cache[u]);
  end;
  clear_uop_way(fill);
  fetch_restart();
  normalize_all();
end;

rule "mispredict redirect"
  fetch.state != FETCH_IDLE
==>
begin
  fetch_restart();
  normalize_all();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "I-cache holds no bytes older than an accepted invalidation"
  forall w: WayId do
    icache[w].valid -> icache[w].version >= ordered_version[icache[w].line]
  end;

invariant "uop cache holds no bytes older than an accepted invalidation"
  forall u: UopWayId do
    uop_cache[u].valid ->
      (uop_cache[u].main.version >= ordered_version[uop_cache[u].main.line]
       & (uop_cache[u].carry ->
            uop_cache[u].prev.version >= ordered_version[uop_cache[u].prev.line]))
  end;

invariant "uop cache is inclusive of the I-cache"
  forall u: UopWayId do
    uop_cache[u].valid ->
      (source_holds(uop_cache[u].main)
       & (uop_cache[u].carry -> source_holds(uop_cache[u].prev)))
  end;

invariant "fill buffer references ways holding its lines"
  fill.valid -> (source_holds(fill.main) & (fill.carry -> source_holds(fill.prev)))
  ;

invariant "unmarked window references ways holding its lines"
  (fetch.state = FETCH_DONE & !fetch.marked) ->
    (source_holds(fetch.main) & (fetch.carry -> source_holds(fetch.prev)));

invariant "one way per line"
  forall w: WayId do forall o: WayId do
    (w != o & icache[w].valid & icache[o].valid) -> icache[w].line != icache[o].line
  end end;

invariant "one uop way per window and entry parcel"
  forall u: UopWayId do forall o: UopWayId do
    (u != o & uop_cache[u].valid & uop_cache[o].valid) ->
      !(uop_cache[u].main.line = uop_cache[o].main.line
        & uop_cache[u].carry = uop_cache[o].carry)
  end end;

invariant "busy buffer is unique per line"
  forall b: BufferId do forall o: BufferId do
    (b != o & buffers[b].busy & buffers[o].busy
     & !buffers[b].killed & !buffers[o].killed) -> buffers[b].line != buffers[o].line
  end end;

liveness "every fetched window is delivered"
  fetch.state = FETCH_IDLE;

liveness "every written line is invalidated"
  forall l: LineId do !invalidate_due[l] end;

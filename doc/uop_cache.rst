.. ============================================================================
.. uop_cache.rst
.. Decoded uop cache datasheet
.. ============================================================================

=========
Uop cache
=========

1 Ports
=======

``flu_uop_cache`` holds 4,096 decoded uops in 64 sets of 8 ways with 8 uops
per way, and a window takes one to three ways of one set. The FTQ looks up
entries ahead of delivery, and each lookup leaves a record for its FTQ entry.
The FTQ then requests the delivery of up to three consecutive entries per
cycle, and each request reads the ways of its record without reading a
tag. The uops of the taken requests are packed into beats of up to eight
uops that may span entry boundaries. The legacy path fills the cache
with the post-fusion uops of whole entries. The unit has the ports of the
following table. Types are those of ``flu_pkg`` and ``flu_uop_cache_pkg``,
and cycles are those of the uop-cache path in doc/architecture.rst.

=======================  ===  ===============================  ================================================
port                     dir  type                             use
=======================  ===  ===============================  ================================================
``clk_i``                in   logic                            clock
``rst_ni``               in   logic                            active-low reset, asynchronous assertion
``cfg_i``                in   ``cfg_t``                        ``uop_cache_off`` stops lookups, delivery hits
                                                               and fills
``context_i``            in   ``context_t``                    privilege, satp mode and ASID of lookups and
                                                               requests. ``single_step`` makes both miss.
``lookup_valid_i``       in   logic [3]                        one lookup per port and cycle, no ready
``lookup_i``             in   ``uc_lookup_t`` [3]              FTQ pointer, window, start (-1 for a carried-in
                                                               start), end parcel, taken, vtype state
``lookup_resp_valid_o``  out  logic [3]                        response in the cycle after the lookup reads
                                                               its tag bank (section 3.3), or none
``lookup_resp_o``        out  ``uc_lookup_resp_t`` [3]         FTQ pointer, hit, carried, ways of parts 0 to 2
                                                               and the last part (section 3)
``req_valid_i``          in   logic [3]                        cycle 1, delivery requests in FTQ order,
                                                               contiguous from bit 0, independent of
                                                               ``req_take_o``
``req_i``                in   ``uc_req_t`` [3]                 cycle 1, see section 4.1. A request with
                                                               ``now`` set comes with a lookup of its window
                                                               on the lookup port of its index.
``req_take_o``           out  logic [2]                        cycle 1, number of requests taken in order,
                                                               after the tag compare
``dlv_valid_o``          out  logic                            beat valid, from registers
``dlv_o``                out  ``uc_beat_t``                    one beat, see section 4.3, from registers
``dlv_ready_i``          in   logic                            the beat transfers when both are high
``fill_valid_i``         in   logic                            one chunk of one entry per cycle, no ready. The
                                                               cache may drop any fill.
``fill_i``               in   ``uc_fill_t``                    see section 5
``ic_evict_valid_i``     in   logic                            pulse, I-cache ``ic_evict_valid_o``
``ic_evict_i``           in   ``ic_ref_t``                     I-cache (set, way) cleared in that cycle
``ic_flush_all_i``       in   logic                            pulse, I-cache ``ic_flush_all_o``
``fence_i_i``            in   logic                            pulse, FTQ ``fence_i_o``
``sfence_valid_i``       in   logic                            pulse, FTQ ``sfence_valid_o``
``flush_all_i``          in   logic                            back-end redirect, drops requests in flight,
                                                               buffered uops and lookup responses
``fetch_flush_i``        in   ``fetch_flush_t``                drops the deliveries of the covered entries
``uop_cache_miss_o``     out  logic                            cycle 2 pulse, a request taken in cycle 1
                                                               failed its check
``record_live_o``        out  logic [64]                       per FTQ slot, the record of the slot's last
                                                               lookup hit and has not failed (section 3.2),
                                                               from registers
=======================  ===  ===============================  ================================================

2 Storage
=========

The set index is window address bits [10:5] (window bits [5:0]). The flop
tags hold only what a lookup compares and what a pack needs before the data
arrive. Only the valid bits are reset, and every tag read is gated by its
valid bit. The fields of the tag of one way are listed below.

===================  ===================================================================
field                content
===================  ===================================================================
page                 index of the page table entry that holds the window's page number
                     (address bits [47:12]) and context (section 2.1)
mid                  address bit [11] (window bit [6]), between the set index and the
                     page number
start                entry parcel, -1 when the entry begins with a carried-in instruction
vec, entry_vtype     vector flag and the vtype at the entry start
end_parcel           last parcel of the cached entry
carry_out            the entry ends with the first half of a straddling instruction
part, last_part      place of this way in the window, and the ways of the window minus one
count                uops of the way (0 to 8)
ic_way               I-cache way of the window's line
carried,             the entry starts with a carried half, and the I-cache way of the
carried_way          previous line
===================  ===================================================================

A way takes 41 bits with its valid bit, 20,992 bits for the 512 ways. The
I-cache sets of both references follow from the window address, because
the I-cache is indexed by address bits [11:6]. The window's own line sits in
I-cache set window bits [6:1], and the line of a carried half in set
(window - 1) bits [6:1]. Both lie below the page number, in the set index and
``mid``. A fill whose references name other sets is not cached (section
5.2).

2.1 Page table
--------------

The page numbers and contexts of the cached windows are held once, in a
page table of 16 entries in flops, and every way names its entry. An entry
holds the fields of the following table, 60 bits with its valid bit.

===================  ===================================================================
field                content
===================  ===================================================================
num                  address bits [47:12] (window bits [42:7]), the 4 KiB page of the
                     window
ctx                  privilege, satp mode and ASID of the fill
global_page          global bit of the page
===================  ===================================================================

The commit's compare (section 5.3) looks for the entry whose page number,
privilege, satp mode and global bit equal the fill's, with an equal ASID
unless the page is global. In the cycle in which the compare is granted,
a fill without such an entry takes the first free entry, or else the
entry after a pointer that turns at each replacement, skipping the entry
of the previous granted compare, whose commit may write in that cycle.
The commit writes the entry's index into its ways. A replaced entry clears
the valid bit of every way that names it in that cycle, so no way is left
pointing at another page, and the lookups of that cycle still compare
those ways under the old entry. fence.i, sfence.vma and ``ic_flush_all_i``
free every entry along with every way. Only the valid bits and the
pointer are reset.

A replacement is an eviction, not an invalidation. The data rows of the
cleared ways are unchanged until a commit writes them, and that commit
fails the records that name them (section 3.2), so a record of a cleared
way still delivers the uops of the window it was looked up for. The
invalidations of section 6 fail records whether or not a replacement came
first.

Data sit in eight banks, one per way. A bank is a ``flu_ram_sp`` of 64 rows
by 1,280 bits, which the wrapper builds from five 64 x 256 macros, and one
row holds one set. The row of a way is laid out as in the following table.
Part k of a window holds its uops 8k to 8k+7, and every way of a window
holds the same window description.

==============  =======  ==================================================================
bits            width    content
==============  =======  ==================================================================
128k to         120      ``uop_t`` of slot k (0 to 7)
128k + 119
128k + 120 to   4        last parcel of the instruction (or of the second instruction of a
128k + 123               fused pair) of slot k
1024 to 1031    8        ``sp_reset`` of slots 0 to 7
1032 to 1039    8        ``sp_abs`` of slots 0 to 7
1040 to 1135    96       ``sp_rel`` of slot k in bits 1040 + 12k to 1051 + 12k, the stack
                         delta before the uop
1136 to 1148    13       ``sp_net_abs`` and ``sp_net``, the stack delta after the entry's
                         last uop
1149 to 1157    9        exit vtype of the whole entry
1158 to 1173    16       ``iend_mask``, parcels where an instruction ends
1174 to 1189    16       ``jump_mask``, parcels where a direct jump (``CF_JUMP``,
                         ``CF_CALL``) ends
1190 to 1205    16       ``cf_mask``, parcels where a control transfer ends
==============  =======  ==================================================================

The remaining bits of the row are written as zero. The mask checks, the
kept counts of a shortened hit and the exit vtype are formed from the row
in cycle 2.

3 Lookup
========

3.1 Compare
-----------

A lookup compares the 8 ways of its set in flops, in the tag bank of the
set (section 3.3). Each request first finds the page table entries that
hold its page number, and of these the lookups keep the entries whose
privilege and satp mode equal the current ones and whose ASID is equal or
global bit set. A way matches when it is valid, its entry is one of these,
and its ``mid`` bit and start equal the lookup's. The vtype takes no
part, so a vector window is looked up under any vtype and the entry vtype is
checked at delivery (section 4.5). A lookup with start 0 takes the ways of a
window cached with start -1 only when no way of the set holds the window
with start 0, and its response then sets ``carried``, so that the FTQ
requests the entry with the carried-in start. The compare leaves out a way
that a clear of the same cycle empties, a way that the registered
broadcast names (section 6) and the ways that the commit of the cycle may
write or clear.

A lookup hits when the ways of parts 0 to ``last_part`` all match, its end
is at or below the cached end, the cache is enabled and single-step is off.
The response follows in the cycle after the read (section 3.3). The mask checks (instruction end,
control transfer at a taken end, direct jump before the end) need the data
row, so they are made at delivery (section 4.2). A request with ``now``
set uses the compare of the lookup on the port of its index (section 4.1).

3.2 Records
-----------

The response of each lookup is also written, as a record, into a table of 64
entries indexed by the FTQ slot of the lookup. A record holds the hit flag,
the set, the cached start, ``last_part``, the way and uop count of each part,
the I-cache references with their sets, the vector flag, the entry vtype,
the cached end and the carry-out. The table's hit flags are reset and shown
on ``record_live_o``.

Every event that can make a record stale is registered and fails the
records in the cycle after it, as listed in the following table. The
records in the table, the records of the lookup response stage and the
records of the requests in their cycle 1 and cycle 2 are all failed the same
way. A lookup in the event's own cycle reads the tags before the event and
therefore answers from the response stage, where the event fails it.

==========================================  ==============================================
event in cycle E                            records failed in cycle E + 1
==========================================  ==============================================
I-cache broadcast (``ic_evict_i``)          records whose own or carried reference equals
                                            the broadcast (set and way)
commit that writes                          records of the commit's set that name a way
                                            the commit writes or clears
fence.i, sfence.vma, ``ic_flush_all_i``,    every record
fusion turned off for a pair (section 7)
change of privilege, satp mode or ASID      every record made before the change, so not
                                            those of lookups in cycle E itself
==========================================  ==============================================

A commit that a cached copy covers writes nothing and fails no record
(section 5.3). ``uop_cache_off`` and ``single_step`` fail no record, because
a request checks both in its own cycle.

3.3 Tag banks
-------------

The flop tags sit in four banks by set bits [1:0], so a bank holds 16
sets. Each bank reads one set a cycle and compares its 8 ways with one
window, entry parcel and context, so the tag store makes four set reads
of 16 sets a cycle. The reads of a cycle are requested by the lookups of
requests with ``now``, the look-ahead lookup of each port and the commit's
same-window compare (section 5.3). A lookup of a request with ``now`` is
compared with the window and entry parcel of the request itself, which
equal those of its lookup. A new look-ahead lookup is registered on its
port (staged) and requests its bank in the next cycle at the earliest, so
the allocation logic that drives the lookup ports reaches no bank choice.
Each bank serves its requests in the order of the following table, and
every lookup of the winner's window and entry parcel shares the winner's
read.

=====  ====================================================================
order  request
=====  ====================================================================
1      lookups of requests with ``now``, in port order
2      the commit's compare once it has lost its bank in two cycles
3      held look-ahead lookups that lost their bank in two cycles or more
4      other held look-ahead lookups, in port order
5      staged look-ahead lookups, in port order
6      the commit's compare
=====  ====================================================================

A staged lookup that loses its bank is held on its port and reads in a
later cycle, ahead of the port's staged lookup. A staged or held lookup
reads the tags as the events of the cycles before its read left them.
Every event of the cycle in which it reads applies to it as to a lookup of
that cycle (section 3.2), and its response follows in the next cycle, so
a response comes two cycles after the lookup at the earliest. Port order
is FTQ order for the lookups of the entries allocated in a cycle. A staged
lookup that finds its port holding a lookup takes the hold when the held
lookup reads, is flushed or is replaced. When the held lookup loses again,
the staged lookup is not held but answers a miss in the next cycle, in the
response slot that the held lookup leaves free, so its entry takes the
legacy path and never waits for a mark. A flush drops the staged lookups
that it covers in the cycle they read, and the held lookups that it covers.
In the cycle they arrive, lookups are dropped only by a whole flush. A
partial flush reaches the unit a cycle after the FTQ has cut its entries,
or drops no entry, so a lookup that arrives with it belongs to a live entry
and is kept. A new lookup of the FTQ slot of a staged
or held lookup replaces it. No response therefore follows the allocation
of its FTQ slot, and no two responses of a cycle write one record. A new
lookup equal in every field to a staged or held one is dropped, and the
older lookup answers for it. The path choice repeats the lookup of an
entry without a mark in every cycle, and a repeat that replaced the older
lookup would keep that entry from ever getting a response. An entry whose lookup
a flush dropped is looked up again by the path choice, as after a
back-end flush.

A redirect presents its target and the carried-in next window, which sit
in consecutive sets and so in different banks (set 63 and set 0 included),
so the lookups of a redirect never wait and the target's check keeps its
cycle. A lookup with ``now`` that loses its bank to an older one of
another window misses, and its request fails its check.

4 Delivery
==========

4.1 Requests
------------

The FTQ presents up to three delivery requests per cycle in FTQ order, with
a valid mask contiguous from bit 0, and ``req_take_o`` returns how many of
them the unit took in that cycle. The FTQ keeps the others and may present
anything in the next cycle, because a request has no stability rule. A
request reads the record of its FTQ slot. A request with ``now`` set has no
record. The consumer presents a lookup of the same window and entry parcel
on the lookup port of the same index in the request cycle, and the compare
of that lookup serves as the request's record, so the first request after a
redirect can arrive in cycle 1. That lookup gives no response and leaves no
record. The fields of a request are given in the following table.

==============  ================================================================
field           content
==============  ================================================================
ftq             FTQ pointer of the entry, returned in its record
window, start   window address and entry parcel (-1 for a carried-in start)
end_parcel      last parcel of the entry as known in cycle 1
end_final       the end is final. When it is clear, ``end_parcel`` is an upper
                bound, and the unit uses the lower of it and the cached end.
taken           the entry ends with a predicted-taken transfer, used when
                ``end_final`` is set
now             compare the window in the request cycle, without a record
==============  ================================================================

When the end is not final and reaches the cached end, the check counts the
end as taken if a control transfer ends there. A redirect to the last parcel
of a window presents the target entry and the carried-in next window (start
-1, ``end_parcel`` 15, ``end_final`` clear) in the same cycle, both with
``now`` set, so a straddling target keeps the 5-cycle budget (DR-16). A
fence.i or sfence.vma clears the tags in cycle 1 of its redirect, and the
compare of that cycle leaves out every way, so the target misses (DR-19).

4.2 Pipeline
------------

In cycle 1 each request takes its record, from the table or, with ``now``,
from the compare of its lookup port. The ways of a record that hit decide
the take, and no tag is read. Requests are taken in order while the
following conditions hold, and the first that fails stops the take for the
cycle:

* the request is valid and the unit is not blocked by a failed check or a
  flush of the same cycle,
* the ways of the taken requests are three or fewer,
* no way shares a bank with an older request of the cycle or with a commit
  of the cycle that may write,
* the pack buffer has room for 8 uops a way and one entry a request,
* no older request of the cycle keeps fewer uops than its record counts.

A request whose record counts no uops, such as the entry of a restart
target in parcel 15 that holds only the first half of its instruction,
reads no bank and takes no lane. Its record gets the entry vtype as exit
vtype and no control transfer, instruction end or stack delta, which is
what the fill writes into the row of such an entry, so the carried-in
window behind it is taken in the same cycle even when both sit in one way
bank. The banks that the records of the offered requests name are read in cycle
1, taken or not, at the set of the oldest request that names them, so the
bank enables do not wait for the take. The part of the check that needs no data is registered with the request: the
record's hit flag, a start equal to the request's, a final end at or below
the cached end, and no registered event against the record (section 3.2,
the context change only for a record from the table). In cycle 2 the check
adds the event of cycle 1, reads the window description of the part-0 row
and applies the mask checks of the following table, and the kept uops of
the ways are written into the pack buffer (section 4.7).

===========================================  =============================================
condition, on the window description         outcome
===========================================  =============================================
end below the cached end and not on an       failed record
instruction end
taken, and no control transfer ends there    failed record, so that decode issues its
                                             redirect
a direct jump ends at or before the end,     failed record, so that decode issues its
other than a taken end                       redirect
===========================================  =============================================

An entry keeps the uops whose instruction ends, stored in the row beside
each uop, lie at or before its end. The kept uops are a prefix of the
entry's uops, and an entry whose end lies below the cached end keeps fewer
than its record counts. A failure of the registered part of the check drops
the entry's uops and those of the younger entries of the cycle, gives an
empty failed record and blocks the take (section 4.4). A failed mask check
keeps the entry's uops behind a failed record and blocks nothing, because
the consumer drops the entry and every younger one. The head of the buffer
drives ``dlv_o`` from cycle 3. Three windows of 3, 8 and 1 uops deliver 8
uops per cycle when their ways sit in three banks (see section 10 for the
measured rates).

4.3 Beats
---------

A beat holds up to 8 uops of up to three consecutive entries, the oldest
first. Beat entry 0 may have started in an earlier beat. An entry ends in
the beat when its last kept uop fits, and an entry without uops ends as soon
as the older entries of the beat have ended. Only the last entry of a beat
can continue into the next. Every entry with a uop or its end in the beat
shows its whole record, so the consumer can check an entry with its first
uop. While ``dlv_ready_i`` is low the number of entries a beat may show is
frozen, so the beat stays unchanged until it transfers or a flush arrives. The fields of a beat are given in the
following table.

================  ==============================================================
field             content
================  ==============================================================
valid [8]         the slot holds a uop, contiguous from slot 0
uops [8]          ``uop_t``, each with its parcel offset and ``last`` flag
entry [8]         beat entry (0 to 2) of the slot's uop
entry_end [8]     the slot holds the last kept uop of its entry
entry_valid [3]   beat entry k has a uop or its end in this beat
record_valid [3]  beat entry k ends in this beat, contiguous from bit 0
records [3]       record of beat entry k, valid with ``entry_valid``
================  ==============================================================

A record has the fields of the following table. A failed check gives a
record with ``hit`` clear, the FTQ pointer and no other field.

============  ==================================================================
field         content
============  ==================================================================
ftq           FTQ pointer of the request
hit           the delivery check passed
start         cached entry parcel (-1 for a carried-in start)
vec           the window holds vector uops or vector configuration
entry_vtype   vtype at the entry start
exit_vtype    vtype after the kept uops
carry_out     the entry ends with the first half of a straddling instruction
end_parcel    cached end parcel
cf_mask       parcels where a control transfer ends
jump_mask     parcels where a direct jump (``CF_JUMP``, ``CF_CALL``) ends
iend_mask     parcels where an instruction ends
============  ==================================================================

4.4 Failed checks and flushes
-----------------------------

A failed check is found in cycle 2, after the take. An entry that fails the
registered part of the check (section 4.2) gives its record in order, the
younger requests taken in the same cycle are dropped without uops or record,
and ``uop_cache_miss_o`` pulses in cycle 2.
From cycle 2 the unit takes no request until ``flush_all_i``, or a
``fetch_flush_i`` that covers the failed entry, arrives. A flush in cycle 2
that already covers the failed entry leaves the unit open. The consumer sends
the failed entry and every younger one to the legacy path and flushes the
unit from the failed entry. A flush drops the covered entries in the read
stage and the pack buffer, and no request is taken in a flush cycle.

4.5 Checks left to the consumer
-------------------------------

The unit checks the record, the parts, the requested end and the masks. The
stage in cycle 4 must also compare ``entry_vtype`` with the tracked vtype
when ``vec`` is set (an unknown tracked vtype fails the entry), and
``start`` with the carry state left by the previous entry (-1 after a
carry-out, else 0 or the entry's own start), and must drop the entry and
every younger one after a failed record. When the end was not final, the
stage checks the final end against the record's masks with the rules of
section 4.2. A mismatch sends the entry and every younger entry to the legacy
path.

4.6 Shortened hits
------------------

A delivery whose end lies below the cached end keeps the uops up to it.
Its ``carry_out`` is 0, and its ``exit_vtype`` is the vtype set by the last
kept vsetvli or vsetivli, or the entry vtype when none is kept. A full hit
returns the stored carry-out and exit vtype. The vtype of a setter follows
the vtype rules of doc/sequencer.rst (``vill`` for a reserved SEW, LMUL or
zimm bit). When the end final after BP2 lies below the requested end, the
trim stage in cycle 4 cuts again with the same rule.

4.7 Pack buffer
---------------

The pack buffer holds the uops of the taken entries in a ring of 40 places
and their records in a ring of 16 entries, with the sizes of the following
table.

==========================  ======  ==========================================
item                        value   reason
==========================  ======  ==========================================
places                      40      5 rows of 8 columns, place p in column
                                    p mod 8
entries                     16      with 8 entries the fused loop of section
                                    10 delivered 7.06 uops per cycle on seed 1
room a way takes at take    8       an adder of the records' counts would lie
                                    on the path choice's pointer loop
==========================  ======  ==========================================

Because a taken way reserves 8 places while the uops in flight count by
their records, a take of three ways needs 24 free places beside the 8 of
the previous take and the 8 of a full beat, so 40 places keep 8 uops per
cycle flowing. With the buffer set to 32 places the loop of 3, 8 and 1
uops of section 10 delivered 7.20 uops per cycle and the fused loop 5.39.
Both figures come from ``make unit-uop_cache`` on seed 1.

The uops are placed by the counts the entries keep, in lane order behind the
tail, never by the record's counts, so the valid slots of a beat stay
contiguous whatever an entry keeps. The kept counts of the older lanes, read
from the data row in cycle 2, give each lane's offset from the tail as a
one-hot vector, which selects the lane's first place among places formed
from registers. The lane's eight slots are turned by the column of that
place (a three-stage rotation), so that the lane gives one uop to each
column, and each column writes the row its uop falls in. The three lanes
cover places that do not overlap. The take still ends its cycle at an entry
that keeps fewer uops than its record counts (section 4.2). An entry never
keeps more uops than its record counts, so the room reserved at the take
bounds every write.

A beat reads the eight places from the head. Each column reads the row of
its place through a one-hot select decoded from the next head a cycle early,
and the eight columns are turned into beat order by the head's column. The
records of the three beat entries are read the same way from the entry
ring. A flush that covers part of the buffer cuts both rings at the first
covered entry, whose first place is kept with its record.

The synthesis figures of the pack stage alone are given in section 11.

5 Fill
======

5.1 Chunks
----------

The fill port takes the uops of one entry in one or more chunks, one chunk
per cycle, with the fields of the following table.

==================  ============  ================================================================
field               valid with    content
==================  ============  ================================================================
ftq                 every chunk   FTQ pointer of the entry
first, last         every chunk   first and last chunk of the entry (both for a one-chunk entry)
count, uops [8]     every chunk   post-fusion uops, 0 to 8, in program order
rom [8]             every chunk   the uop came from the sequencer ROM
vec_returned [8]    every chunk   the uop was cracked under a vtype returned by the back end
fault               every chunk   the entry has a fetch fault
window, start       first         window address and entry parcel (-1 for a carried-in start)
ctx, global_page    first         context under which the entry was decoded, and the page's
                                  global bit
ic_valid, ic        first         the window was read from an I-cache way, and that way
carried,            first         the entry starts with a carried half, and the (set, way) of
carried_ic                        the previous line
entry_vstate        first         vtype state at the entry start
end_parcel          last          entry end
carry_out           last          the entry ends with the first half of a straddling instruction
exit_vstate         last          vtype state after the entry
==================  ============  ================================================================

A first chunk always starts a new entry and drops any entry being
collected. A later chunk of another FTQ pointer drops the entry being
collected. An entry with only the first half of a straddling instruction
is one chunk with ``count`` 0, ``first``, ``last`` and ``carry_out`` set,
and is cached as one way with no uops.

5.2 Commit rules
----------------

The entry is committed in the cycle after its compare reads the tag bank
of its set (section 5.3) unless one of the conditions of the following
table held on any of its chunks or in any cycle up to the commit.

===================================================  ======================================
condition                                            reason
===================================================  ======================================
``fault``, a ``CLS_FAULT`` uop, a ROM uop or a       not cached by rule
``vec_returned`` uop
more than 24 uops, or more than 8 per way of a set   a window takes at most three ways,
of fewer than three ways                             each of a different way bank
``ic_valid`` = 0                                     bytes from a miss buffer have no way
vector window with an unknown entry or exit vtype    the tag needs both (an entry with a
                                                     vsetvl is never cached)
``uop_cache_off`` on any chunk                       disabled
a fused pair whose fusion is off (section 7)         fusion off
broadcast of ``ic`` or ``carried_ic``                inclusion (P10, P11)
fence.i or sfence.vma                                dropped fill buffer (P11, P16)
``ic.set`` other than window bits [6:1], or          the tags keep only the ways of the
``carried_ic.set`` other than (window - 1) bits      references (section 2)
[6:1]
``sp_wide`` on any chunk                             a relative stack delta outside 12 bits
===================================================  ======================================

A mispredict or a flush does not drop the entry. A new entry may start
loading in the commit cycle. A first chunk that arrives while a complete
entry waits for its compare is not taken, and the rest of its entry is
not cached, so one commit at most is in flight.

5.3 Commit pipeline
-------------------

The commit is spread over the cycles of the entry so that no cycle holds
the victim choice, the compare and the writes together. The first chunk of
an entry names its set, and in that cycle the victims are ranked and
registered. The steps are given in the following table.

==================  ==============================================================
cycle               step
==================  ==============================================================
first chunk         rank the ways of the set and register the best three
last chunk and      ask for the tag bank of the set. In the cycle the bank is
later               granted, compare its tags with the entry's window, and register
                    the ways that hold it (DR-7) and whether they form a copy
                    that covers the entry. Find or place the entry's page table
                    entry (section 2.1)
commit (compare     unless a copy covers the entry, write tags, valid bits and
+ 1)                banks of the first ``last_part`` + 1 victims and clear the
                    other registered same-window ways
==================  ==============================================================

A valid copy covers the entry when it holds every part, has the same
window, entry parcel and context, the same vector flag and, for a vector
window, the same entry vtype, and either a cached end above the entry's end,
or the same end with a carry-out or without one on the entry. Such a commit
writes nothing and fails no record, so legacy deliveries of a loop's older
iterations leave the records of the newer ones in place (DR-17). A longer
fill is not covered, replaces the shorter copy and fails its records
(DR-18). A copy whose ways the registered broadcast names in the commit
cycle does not cover. A compare in the cycle of an older commit's write
takes that write into account, so the registered same-window ways and the
cover are those of the commit cycle, and two fills of a one-window loop
never leave two copies (DR-24).

A commit counts as part of the fill buffer until its tag write. fence.i,
sfence.vma, ``ic_flush_all_i`` and a broadcast of the entry's own or
carried line cancel it in every cycle from its chunks to its write, and a
clear in the write cycle beats the write. The compare is not granted in a
cycle of ``flush_all_i`` or ``fetch_flush_i``, so no commit writes in
cycle 1 of a restart and takes a way bank that the restart's requests
need. A tag bank that the compare wins in such a cycle reads for no
request. The tag write follows the last chunk by at most three cycles (two
lost compares, the compare, the write), plus one cycle for each flush
cycle and each cycle in which a lookup of a request with ``now`` reads
another set of the same bank. The uop-cache unit test checks this bound
with look-ahead lookups that keep the commit's bank busy.

The rank of a way is its class followed by its place after a pointer that
turns at each written commit. A way is avoided when it belongs to one of the
last two written commits, or when one of the last eight written commits put
a window up to two windows before or after the fill's own into it. The
distance is taken over the whole window address, so the window in set 63
and the next one in set 0 are neighbours. The classes are, in order, free ways not avoided, other
free ways, other ways not avoided, and the rest. A way is free when its valid
bit was clear at the start of the first chunk's cycle and a commit of that
cycle does not write it. The ways of three consecutive windows therefore sit
in different banks unless the set's only free ways are avoided ones (DR-2),
also when other fills come between theirs. When a victim held part of
another window, the other parts of that window stay valid but never hit
again, because a lookup needs every part, until they are replaced or
cleared. The victim choice reads the valid bits of one set and the list of
recent commits, never the tags.

The commit owns its way banks in its write cycle, and the take leaves
requests whose ways use them for a later cycle. A commit that may
write (not covered by the registered compare) reserves its banks, and the
lookups and requests with ``now`` of its cycle leave out the ways it writes
or clears, so a read of a set and way whose commit is in flight misses (C3).
A request with a record that names those ways fails in cycle 2.

6 Invalidation
==============

6.1 Broadcasts
--------------

The I-cache broadcast of a cleared way (``ic_evict_i``, from a line
invalidation, a fill eviction or a parity invalidation) is registered. In
the next cycle it is compared in place with the references of every way:
the way's own reference (window set bits, ``ic_way``) and, when ``carried``
is set, its carried reference (set of the previous line, ``carried_way``).
Only ways of the sets whose windows lie in the line or start with a carried
half from it can match. A matching way is left out of the lookups of that
cycle, and its valid bit is clear from the cycle after. The registered
broadcast fails the records as section 3.2 states. The timing, counted from
a broadcast in cycle E, is given in the following table.

=====================================  ==========================================================
delivery                               outcome
=====================================  ==========================================================
request (cycle 1) in cycle E - 1 or    may return the way's uops
earlier
request in cycle E or E + 1            fails in its cycle 2
request in cycle E + 2 or later        has no record that names the way, and a request with
                                       ``now`` misses
lookup in cycle E                      its record fails in the response stage
lookup in cycle E + 1 or later         misses
=====================================  ==========================================================

The I-cache broadcasts a line invalidation in the cycle after its transfer
(doc/fetch.rst, section 7.1), so a uop-cache read in that cycle or later
misses the line (doc/interface.rst, section 4.9).

6.2 Protocol rules
------------------

The rules of doc/protocol_model.rst apply as in the following table.

====  ==========================================================================================
rule  implementation
====  ==========================================================================================
P10   A chunk whose own or carried (set, way) is broadcast in its cycle is dropped. Windows
      earlier in the legacy path are outside the unit (section 9).
P11   A broadcast of the fill buffer's references drops it and cancels a commit up to its
      write, also while it waits for its compare. fence.i and sfence.vma do the same. A
      mispredict leaves it.
P12   Every way compares both its own and its carried reference with every broadcast, in
      place and one cycle after it (section 6.1).
P13   A commit that writes clears the ways holding the same window and entry parcel. A
      covered commit writes nothing (section 5.3).
P14   A commit that may write owns its banks in its cycle, and no request that reads them is
      taken in that cycle (section 5.3). Lookups of the commit cycle leave out the ways it
      writes or clears, and records that name them fail.
P15   A delivery request fails on a broadcast of its own cycle or of the cycle before
      (section 6.1). Look-ahead hits are records, failed by every event of section 3.2.
P16   fence.i, ``ic_flush_all_i`` and sfence.vma clear every valid bit in their cycle, leave
      every way out of the lookups of that cycle and fail every record.
====  ==========================================================================================

7 Configuration and events
==========================

``cfg_i.uop_cache_off`` makes every lookup and every delivery check miss and
drops fills, and broadcasts, fence.i and sfence.vma still clear ways.
``context_i.single_step`` makes lookups and delivery checks miss.

Fusion is off for a pair when ``cfg_i.fusion_off`` or the pair's bit of
``cfg_i.fuse_pair_off`` is set. In the first cycle in which fusion is off
for a pair that it was on for in the cycle before, the unit clears every
way as a fence.i does (section 6.2, P16): the lookups and requests with
``now`` of that cycle miss, every record fails, and the fill buffer and a
waiting commit are dropped. A fill whose uops hold a fused pair whose
fusion is off is not cached (section 5.2). No entry allocated after the
configuration write therefore receives a fused uop of a pair that is off,
and cached windows that hold only pairs still on are lost with the rest.
Turning fusion on again clears nothing.
``uop_cache_miss_o`` pulses in cycle 2 for a cycle whose first failed
delivery check was in cycle 1, so at most once a request cycle. The ``uop_cache_miss`` event of doc/interface.rst counts every entry
delivered by the legacy path and is formed where the path is chosen, and
so is ``path_switch``.

8 Assertions
============

The modules carry the assertions of the following table.

==========================  ================================================================
assertion                   property
==========================  ================================================================
ReadWriteApart_A            no bank is read and written in one cycle
CommitAvoidsReads_A         no bank of the commit is read in its cycle
CommitWaysDistinct_A        a commit writes last_part + 1 distinct ways
CommitAfterGrant_A,         a commit follows its granted compare by one cycle and writes a
CommitPageValid_A,          valid page table entry of its own page number, context and global
CommitPageSame_A            bit
PageExactUnique_A           at most one page table entry holds a page number, context and
                            global bit
UniqueWindowPart_A          after a commit, one valid way per page table entry, ``mid`` bit,
                            entry parcel and part in that set
CommitNoClear_A,            no commit in a fence.i or sfence.vma cycle
ClearNoCommit_A
CommitOneCycle_A            a commit is not held past its cycle
GrantOnRequest_A            the commit's compare reads a bank only when asked for
FirstNowReads_A             the lookup of a request with ``now`` on port 0 always reads
ResponseOnePerPort_A        a response only for the port's read look-ahead lookup
NowLookedUp_A               a request with ``now`` comes with a lookup of its window and entry
                            parcel on the port of its index (input rule)
RefsImplied_A               a first chunk read from an I-cache way names the sets that its
                            window implies (section 2)
WritesDistinct_A            the lookup responses of one cycle write different records
ReqContiguous_A             request valid bits are contiguous from bit 0 (input rule)
TakeWithinValid_A,          only offered requests are taken, and in order
TakeInOrder_A
LanesWithinLimit_A          at most three banks are read in a cycle
NoTakeWhilePoisoned_A       no request is taken after a failed check until a flush covers it
UopsNoOverflow_A,           buffered and incoming uops and entries stay within 64 and 16
EntriesNoOverflow_A
DlvStable_A                 a beat held by ``dlv_ready_i`` low stays unchanged unless flushed
ValidContiguous_A,          slots and records of a beat are contiguous from 0
RecordsContiguous_A
BeatNotEmpty_A              a valid beat holds a uop or a record
CountMatchesEntries_A       the buffered uop count equals the sum of the entries' counts
RecordsWithEntries_A        an entry that ends in a beat is shown in it
DlvBeatKnown_A              a valid beat has no unknown bit
==========================  ================================================================

9 Connection
============

The unit sits in ``flu_top`` between the FTQ's path choice
(``flu_ftq_path``, doc/ftq.rst section 10) and the merge ahead of the stack
tracker (``flu_uc_merge``). The connections are given in the following
table.

=========================  ===========================================================================
port                       connected to
=========================  ===========================================================================
``lookup_*``               ``flu_ftq_path``. Ports 0 to 2 look up the entries allocated in the cycle
                           with the entry parcel of their PC.
                           Port 2 looks up the next entry of the active path again when it has no
                           mark, because a back-end flush drops the responses in flight, and on the
                           legacy path the entry after the fetch pointer while its mark is a miss.
``req_*``                  ``flu_ftq_path``. Requests are consecutive FTQ entries whose lookup hit
                           and whose end is final, with start -1 for an entry whose lookup set
                           ``carried``. A restart target goes alone with ``end_final`` 0 and end
                           parcel 15, and a target in parcel 15 goes with the carried-in next
                           window (section 4.1), both with ``now`` set.
``record_live_o``          ``flu_ftq_path``, which drops the mark of an entry whose record failed
``dlv_*``                  ``flu_uc_merge``, which converts each beat into tracker slots
``fill_*``                 ``flu_uc_fill_port``, which forms chunks from the legacy uops at the
                           merge
``ic_evict_*``,            I-cache broadcasts, and fence.i and sfence.vma from the FTQ
``ic_flush_all_i``, fence
``flush_all_i``            the back-end restart in its own cycle (cycle 0), so that the request of
                           the restart target is taken in cycle 1
``fetch_flush_i``          every restart in its own cycle, the predictor's partial flushes one
                           cycle later, and the flush from an entry that failed its check
``uop_cache_miss_o``       not used. The ``uop_cache_miss`` event comes from the path choice.
=========================  ===========================================================================

9.1 Merge
---------

The merge checks the record of each entry in the beat where the entry
starts, which every beat of the entry carries. A record fails on ``hit`` =
0, on a vector window whose entry vtype differs from the tracked vtype at
the entry start or is unknown, and on a start that disagrees with the carry
state (-1 exactly when the entry before it ended with a carry-out). While
both paths run, the record of a restart target in parcel 15 (an entry
other than the trim entry) also fails when a direct jump ends in parcel
15. That target is requested without a final end and the trim stage checks
only the window after it, so the legacy path must deliver the jump for
decode to redirect. The uops of the failed entry and of every younger
entry in the beat are dropped, and the legacy path refetches from the
failed entry. When the entry before the failed one, or before the first
entry of a switch to the legacy path, ended with a carry-out, the legacy
fetch reads that earlier entry again from parcel 15 (fetch request
``carried``), so that the aligner forms the straddling instruction for the
failed entry. That earlier entry cannot have retired, because the back end
names an entry only after it has retired a uop of a younger one.

A legacy group clears the carry state. A switch into the uop cache after a
legacy entry that ends with an open first half sets it (``carry_in_i``, one
cycle after the switch), so that the next entry, cached with start -1,
passes its start check. A restart target takes the carry-out of its record
before its end is final, so the trim stage clears the carry state when the
final end lies below the open first half (``trim_carry_clear_i``, one cycle
after the target's outcome), also when no uop is cut.

While both paths run, the legacy group waits at the merge. The merge takes
no legacy group in a cycle with ``legacy_flush_i``, because a restart
target can pass or split after its legacy uops have reached the sequencer
output, and in a cycle with ``seq_hold_i``, in which the trim stage drops
the uop-cache uops of a target that both paths gave up (section 9.2). The
group then waits for a cycle, because the trim stage's cut also clears
everything that the tracker took in that cycle.

The merge tracks the vtype at the end of the delivered uops. After reset
it holds the sequencer's reset state, a known vtype with ``vill`` set
(doc/sequencer.rst). A legacy group loads the vstate of its last uop, a
uop-cache beat the vtype after its last kept uop, a trim cut the vtype
after the last kept uop of the target, and a restore the restored vstate.
The outputs of the merge are given in the following table.

=======================  ==================================================================
output                   meaning
=======================  ==================================================================
``out_*``                uops to the stack tracker, from the beat or from the legacy group
``vstate_o``             tracked vtype, for the lookups and the path choice
``carry_o``              the last passed entry ended with a carry-out
``pass_valid_o``         a beat transfers with one or more passed records
``pass_next_o``          FTQ pointer after the last passed record of that beat
``fail_valid_o``,        a beat transfers with a failed record, and the pointer of that
``fail_ftq_o``           entry
``fail_carried_o``       the entry before the failed one ended with a carry-out
``legacy_last_valid_o``  the newest legacy uop is the last uop of its instruction and no
                         fault uop, cleared by ``flush_all_i`` and ``legacy_flush_i``
``legacy_last_ftq_o``,   FTQ pointer and last parcel of that uop, which the path choice
``legacy_last_end_o``    compares with the end of the entry before a switch to the uop cache
``record_valid_o``,      record of the restart target, valid from the cycle after the beat
``record_o``             that shows it until the path leaves the restart state or a flush
``fill_take_o``          a legacy group transfers, so the fill former registers it
``fill_vstate_o``        tracked vtype before that group
=======================  ==================================================================

The transfer outputs (``out_*``, ``pass_*``, ``fail_*``, ``fill_take_o``)
are valid in the cycle of the transfer. ``vstate_o``, ``carry_o``,
``legacy_last_*`` and ``record_*`` are registered and show the state after a
transfer from the next cycle.

9.2 Trim stage
--------------

The trim stage (``flu_uc_trim``) sits between the tracker and the queue and
cuts the restart target to its final end with the rules of section 4.3.
For a target in parcel 15 it cuts the carried-in next window instead, and
an end on the open first half of a carry-out counts as an instruction end.
A direct jump in the target itself fails its record at the merge (section
9.1).
The record of that window describes the entry after the target only when
the target runs untaken to parcel 15. When the predictor ends the target
taken at its allocation, the entry after it is the branch target, and the
path choice raises ``pair_taken_i`` from a register, so the carried-in
window fails whatever its parcels, and the legacy path delivers the target.
A later override of the target's end cuts the carried-in window and ends
both paths, as described below.
When the final end passes a direct jump that is not its taken end, and an
instruction of the entry ends before that jump, the trim stage keeps the
cached uops up to the last such instruction and reports a split at the
jump's first parcel, so that decode sees the jump and redirects. Otherwise,
when the final end lies past the cached end, the cached entry holds no
carry-out and the record passed, the trim stage keeps the cached uops and
reports a split at the parcel after the cached end. The legacy path then
fetches the rest of the entry from the split parcel, so that the first uops
of the target still arrive in 5 cycles. A cached copy that reaches past a
jump the prediction does not see is common after a longer fill replaced a
shorter copy (section 5.3).

The target is decided with its first uops. Its outcome is reported once,
in the cycle where the stage passes the group that holds the target's last
cached uop or drops a uop of the target, as given in the following table.

=================  ========================================================================
output             meaning
=================  ========================================================================
``done_o``         the target is decided, valid in the transfer cycle of that group
``pass_o``         with ``done_o``, the target passed (also set for a split)
``split_o``        with ``done_o``, the target passed up to its cached end or up to the
                   instruction before a direct jump, and the legacy path continues from
                   ``split_parcel_o``
``cut_o``          a uop of the target was dropped in this transfer, so the tracker
                   continues from ``cut_delta_o`` and ``cut_vstate_o`` (the delta and vtype
                   after the last kept uop, or those before the group when none is kept)
``carry_clear_o``  in the cycle after ``done_o``, the record holds a carry-out and the
                   final end lies below its open first half, so the target ends on an
                   instruction end and the merge clears its carry state
=================  ========================================================================

A line invalidation or an I-cache broadcast (``inval_i``) while the target
is active and before its first group leaves fails the target, and the
legacy path delivers it. An invalidation after that group has left no longer
changes the outcome, because the target's uops were read before it and the
legacy path, which restarts at the entry start, would deliver them a second
time. The final end is final before the first group leaves, so a target
never fails after one of its uops has reached the queue
(``NoFailAfterStart_A``). A group held by a full queue stays at the output
unless an invalidation fails its target or its uops are dropped in the
meantime (``OutputHeld_A``).

Both paths can also end without an outcome of the trim stage. A decode
redirect restarts the legacy path alone, whose uops of the target wait at
the merge, and a predictor override of a target in parcel 15 cuts the
carried-in window that the trim stage holds until its end is final. The
path choice then raises ``drop_all_i`` (or ``drop_i`` for the window alone
when the target passed with a whole instruction) for one cycle, from a
register, and the trim stage drops the uop-cache uops at its input, every
one of them or those of the trim entry, with a cut, so that the tracker
restores its state and clears what it took after them. The inputs are
given in the following table.

================  ==========================================================================
input             meaning
================  ==========================================================================
``drop_all_i``    drop every uop-cache uop at the input, the cycle after a decode redirect or
                  after a cut of the carried-in window when the legacy path goes on with the
                  target. The merge holds its legacy group in the same cycle.
``drop_i``        drop the uop-cache uops of the trim entry, the cycle after a cut of the
                  carried-in window behind a target that passed with a whole instruction,
                  which comes with a legacy flush
================  ==========================================================================

A switch from the legacy path to the uop cache at an entry whose lookup set
``carried`` takes the carry-out of the entry before it from that mark,
because the aligner reports the carry-out only with the window of the
entry (doc/ftq.rst, section 10.4). No switch is made at an entry after one
that starts in parcel 15, which may hold no uop.

9.3 Fill former
---------------

The fill former keeps the I-cache (set, way) of every FTQ entry's window
from its fetch response and clears it when a broadcast names it (P10).
Everything it keeps for an FTQ slot (the (set, way), the next-line read,
the carry-out and the start in parcel 15) is dropped in the cycle after
the FTQ allocates the slot, so an entry whose uops arrive before its own
fetch response, such as a carried-in entry whose one instruction came with
the next-line read of the entry before, is not filled on that pass. It
forms a chunk for the entry in slot 0 of each legacy group and one for the
entry that starts after it, and holds them in a four-chunk queue, whose
chunks are also marked by broadcasts of their own or carried reference,
fence.i and sfence.vma while they wait. A chunk written in the cycle of a
broadcast is compared with the registered broadcast in the next cycle.

The chunks of a group are formed in the cycle after the sequencer hands the
group over. A flush that changes the privilege, satp mode or ASID can come
in that cycle, so the group register keeps the context of the handover
cycle, under which the group was decoded, and every chunk of the group
(also the chunk of an empty entry before it) carries that context. A group
of the flushed path is therefore committed under the context at which it
was decoded and cannot hit under the new one. The group handed over in the flush cycle itself is
dropped.

An entry whose first uop has offset -1 is filled with start -1,
``carried`` set and the (set, way) of the entry before it as
``carried_ic``. An entry that the aligner reported with
a carry-out ends on the uop before parcel 15 and is filled with
``carry_out`` set. An entry that was fetched from parcel 15 and reported
with a carry-out has no uops, and its chunk (no uops, start and end 15) is
formed in the cycle of the carried-in entry's first chunk. It waits in a
register of its own and is sent ahead of the next first chunk, so that it
never comes between the chunks of one entry.
When the carried half came with a redirect from the next line, the fill
needs that read to have used the line of the next entry with no broadcast
of it in between. The (set, way) of the next-line read is kept for every
FTQ entry beside its own (set, way), and every fetch response of the entry
replaces it, so a fetch without the next line clears it. The fill former
drops the fill of an entry that is a fusion-suppress refetch, or was marked
as a hit by its look-ahead lookup, because refilling a cached window makes
its commit replace the ways that the next pass over the window is checked
against.

A vector uop whose vtype became known inside its entry without a vsetvli or
vsetivli was cracked under a vtype returned by the back end, and its chunk
marks it ``vec_returned``. An entry that starts under a returned vtype is
cached, because every check compares the entry vtype with the known
tracked vtype.

10 Verification
===============

``dv/unit/uop_cache/tb_uop_cache.sv`` holds a window-level model of the
cache written from this datasheet. The model keeps each committed window
with its uops, keeps a cached copy that covers a new fill, and marks a
window uncertain when a commit into its set could have evicted it, which it
decides from the ways taken in the set when the commit's first chunk
arrived, because the replacement choice belongs to the design. Ways left by
partly evicted windows are not in the model, so that count also takes the
design's valid bits of the set, which can only add uncertain windows. For
each FTQ slot the model keeps the window that its last lookup found and the
context at that lookup, so a request with a record passes only while that
window is held and the context is unchanged. A certain window must pass its
check and deliver the model's uops and record, an uncertain one may fail,
and an absent one must fail. The beat checker follows the model's entries
across beats and checks every slot, entry index, entry end and record. The
take count is the design's choice, and the model checks that it stays
within the offered requests and is zero after a failed check until the
flush.

The directed cases are given in the following table.

========================  ==================================================================
case                      stimulus and expected outcome
========================  ==================================================================
cold loop                 two windows filled twice, the second fills covered, each delivered
                          from its record once a pass (DR-7, DR-17)
two ends                  a shorter copy replaced by the longer one, which then gives a full
                          and a shortened hit (DR-18)
broadcast                 broadcasts of other lines from lookup to check leave the hit, and
                          one of the window's own line in its check cycle fails it (DR-16)
12 uops                   a window in two ways of different banks
shortened vsetvli         cuts before and after a vsetvli, and an end that is not final
redirect straddle         a zero-uop window at parcel 15 and its carried-in next window
                          requested together with ``now``, both taken in the request cycle
                          and delivered from cycle 3 (DR-16)
commit against read       a covered refill in the cycle of a read, which hits (DR-17), and a
                          longer fill in the cycle of a read of the shorter copy, which
                          misses (C3), after which both ends hit
failed later entry        three requests whose middle one is absent: one delivery, one
                          failed record, nothing taken until the flush
bank conflict             two windows of different sets in one bank, taken one a cycle
partial flush             a flush from the second of three buffered entries
disable and single-step   requests fail while either is set
fusion off                a window with a fused pair, a record of it requested in the cycle
                          fusion is turned off, and fills while it is off: the record fails,
                          the window misses, and only a fill without the pair is cached.
                          Fusion on again, then another pair off, clears the window, and
                          the window's own pair off refuses its fill
fill rules                ROM, fault, returned vtype, no I-cache way, 25 uops, disabled
reset                     reset in mid-traffic, then a lookup, a request and a fill in the
                          first cycle after it
hot loops                 windows of 3, 8 and 1 uops (head at byte 20), and of 2, 5 and 1
                          uops with four fused pairs, 60 iterations with requests always
                          offered and the output always ready, and the first loop again
                          with six fills of other sets between its second and third
                          window
one tag bank              three lookups of three sets of one bank respond in three
                          consecutive cycles in port order, three lookups of one window
                          share a read, and a new lookup of a staged lookup's FTQ slot
                          replaces it (DR-21)
set wrap                  a redirect to parcel 15 of the window in set 63 and its
                          carried-in next window in set 0, filled eight commits apart,
                          both taken in the request cycle and delivered from cycle 3
held commit               look-ahead lookups keep three banks busy from the last chunk,
                          and the tag write follows within 3 cycles. fence.i and a
                          broadcast of the entry's line in each cycle from the last chunk
                          to the write cancel the commit (DR-24)
held cold loop            six fills of one window in consecutive cycles while its first
                          commit waits for its bank leave one copy, which hits (DR-24)
shortened before younger  a full way, a window cached to parcel 15 with 7 uops and
                          requested to parcel 7, which keeps 3, and a younger entry of 4
                          uops: all three hit, and one beat holds the last kept uop and
                          the younger entry's first uop in adjacent slots (DR-22)
page table                windows of 17 pages filled in turn: the last page replaces the
                          page table entry of the first, whose window then misses, and the
                          windows of the other 16 pages hit
========================  ==================================================================

The model serves the tag banks by the order of section 3.3 and checks
which lookups and which compare read in each cycle. It takes from the design
only the fill buffer's request for a compare and the window it shows,
because both depend on whether the last chunk was taken, and it checks them
against its own waiting entry. A commit whose covering copy may have been
evicted writes or not as the design's victim choice left that copy, so the
model takes that outcome from the design's commit. A lookup's hit is modelled at its read
cycle, and a commit in the cycle after its compare. The held commit case
reads the cycle of the tag write from the design to check it against the
bound, and the held cold loop counts the valid copies of its window in the
design's tags.

The model keeps its own page table by the rules of section 2.1 and updates
it at each granted compare. The windows of a replaced entry become
uncertain, because their records still deliver while a lookup misses them.
The random traffic uses pages of two ASIDs, which the 16 entries hold, so it
replaces no entry, and the page table case is the test of a replacement.

Random traffic of 30,000 cycles then mixes fills (a sixth of them with
start -1), lookups on three ports, requests with the record of a lookup hit
(with start -1 when the response sets ``carried``) and requests with
``now`` (a quarter of them with an end that is not final), broadcasts,
fence.i, sfence.vma, full and partial flushes, ASID changes, disable,
fusion-disable and single-step toggles, with the output ready in 70 % of the
cycles. Every fill of a window and entry parcel carries the same
instructions and the same I-cache way, as the I-cache guarantees while the
line is held, so a covering copy always holds the uops that a shorter fill
would.

``make formal`` also builds the testbench at the reduced sizes of the
proofs (4-parcel windows, 2 sets of 2 ways, one tag bank, 4 FTQ slots) and
runs one directed case on the same seeds in place of the cases above. Six
entries of a loop whose head lies in parcel 2 of its window, in one- and
two-instruction windows, are each filled and then requested four times
over, the head also as a restart target with an end that is not final, and
every delivered uop is checked against the model. A window of 16 uops must
then hit in two ways and one of 17 uops must not be cached. The random
traffic is not run at these sizes, because it keeps more requests in flight
than 4 FTQ slots allow.

The results of ``make unit-uop_cache`` with the simulator, on the seeds of
``dv/unit/uop_cache/seeds``, are given in the following table. Failed
checks are mostly requests with ``now`` for windows that were never
committed or were cleared. Commits include the covered ones. The checks
are those of the directed cases and of the random traffic, and the other
columns count the random traffic.

====  =======  ===========  =======  ======  ==============  =============  ======
seed  checks   lookup hits  commits  uops    hits delivered  failed checks  result
====  =======  ===========  =======  ======  ==============  =============  ======
1     35,645   2,276        1,976    10,584  1,782           3,849          pass
2     35,696   2,408        2,048    13,775  1,812           3,736          pass
3     36,036   2,797        2,050    12,013  2,003           3,818          pass
====  =======  ===========  =======  ======  ==============  =============  ======

The tag banks gave the figures of the following table on the same runs. A
held lookup is one that lost its bank at least once, and a refused lookup
met a held lookup on its port that lost again and answered a miss. The
assertion ``NoLookupLost_A`` of the tag store checks that every staged
look-ahead lookup that no flush or new lookup cancels reads, is held or
answers a miss. The compare's longest wait
includes the cycles taken by lookups of requests with ``now`` and by
flushes, which the random traffic presents far more often than a front end
does. In the held commit case the tag write came 3 cycles after the last
chunk on every seed.

====  =============  ===============  ========================
seed  held lookups   refused lookups  longest compare wait
====  =============  ===============  ========================
1     4,530          505              10 cycles
2     4,511          617              8 cycles
3     4,618          567              9 cycles
====  =============  ===============  ========================

The hot loops of the same target delivered the rates of the following
table on every seed, counted from the first to the last beat of 60
iterations.

=========================  ============  ==========  ===============
loop                       uops          cycles      uops per cycle
=========================  ============  ==========  ===============
windows of 3, 8 and 1      720           91          7.91
windows of 2, 5 and 1      480           60          8.00
3, 8 and 1, filled apart   720           91          7.91
=========================  ============  ==========  ===============

The loop of 3, 8 and 1 uops takes one cycle over 90, because one beat near
the start stops at its third entry with 7 uops and the last beat holds the
one uop left. Every other beat holds 8. Mutants M33, M65 and M79 to M86 of
dv/mutants/README.rst are drawn in the pack stage.

11 Known limitations
====================

* The tag store meets its budget of 125,000 cells with 106,563 cells
  (``make synth-unit UNIT=flu_uop_cache_tags``, with ``flu_pkg``,
  ``flu_uop_cache_pkg`` and the module as ``UNIT_FILES``), and misses the
  2.5 ns clock by 144.8 ps on the path from ``compare_valid_i`` through the
  bank choice and the compare to ``now_rec_o``. Every path that starts at a
  register meets the clock. Each of the 20,480 tag bits still takes a flop,
  a hold gate and an inverter, because the clock gates and the inverting AOI
  cells of the library are not used in synthesis.
* A program whose cached windows span more than 16 pages and contexts
  replaces page table entries, and every replacement empties the ways of
  the replaced entry, hot windows among them. The replacement takes no
  account of how many ways use an entry.
* The unit misses the 2.5 ns clock and its budget of 225,000 cells in
  ``make synth-unit UNIT=flu_uop_cache``. Its two changes of this release
  were measured apart, each on the RTL without the other. With the staged
  look-ahead lookups alone it gave 335,499 cells and a miss of 1,298.3 ps
  (syn/README.rst, section 5.9), with the worst path from the request port
  of a request with ``now`` through the row select of a tag bank and the
  compare into the take and ``req_take_o``; the worst path from a register
  missed by 997.1 ps, from a held lookup through the same select. With the
  page table alone it gave 243,309 cells and a miss of 1,442.3 ps from the
  lookup ports through the bank choice (syn/README.rst, section 5.10),
  about 770 ps by the layout estimate. The unit with both changes was not synthesized alone.
  Each bank reads one set a cycle for all its requests, so the held and
  staged look-ahead lookups and the commit's compare still reach the row
  select. A set read of its own in each bank for the lookups with ``now``
  would take the registered requests off the take path, at the cost of
  four more reads of 16 sets. The pack stage is the other part of the cell
  count.
* The pack stage alone (``make synth-unit UNIT=flu_uop_cache_pack`` with
  ``UNIT_FILES`` naming ``flu_pkg``, ``flu_uop_cache_pkg`` and the module)
  gives 67,950 cells and meets 2.5 ns with 118.1 ps of slack, so it misses
  its budget of 60,000 cells. The netlist holds 7,547 flops and 9,381
  single inverters, most of them on the flops' inverted outputs. By the
  rough count that synthesis logs, 27 % of the gates come from the reads of
  three lanes from the eight banks, 17 % from the 5,360 bits of the 40
  places and 8 % from the lane rotations. A take by the records' exact uop
  counts would allow 32 places, which by the same proportions would save
  some 5,000 cells, at the cost of an adder on the path choice's pointer
  loop. That variant was not built.
* A lookup checks only the cached end, so a record can hit for an entry
  whose end is not on an instruction end or whose prediction passes a
  direct jump. Such an entry fails its mask check in cycle 2 and goes to the
  legacy path with a path switch, where a lookup miss would have avoided
  the switch.
* The lookup port of a request with ``now`` cannot look up an allocated
  entry in the same cycle, so the path choice looks that entry up again
  later.
* Records are failed by every commit that writes a way they name, also when
  the new window leaves the named uops unchanged in the bank.
* A fill chunk holds one entry and a legacy group gives chunks for two
  entries, so an entry that starts third in a group is filled on a later
  pass.
* A restart target in parcel 15 is always requested with the carried-in
  next window. When the target is a 16-bit instruction, that second
  request fails, and the legacy path takes over at the next window.
* A split restart target is the only entry that two paths deliver. Its
  legacy part is not filled.
* A cycle reads at most three ways and a beat holds at most three entries,
  so windows of one or two uops deliver at most three entries a cycle.
* After a failed check the unit takes no request until a flush covers the
  failed entry, so the consumer must flush the unit whenever it sends an
  entry to the legacy path.
* An end that is not final and lies below the cached end must fall on an
  instruction end, or the check fails.
* A look-ahead lookup that finds its port holding a lookup that loses its
  bank again answers a miss, so its entry takes the legacy path even when
  the window is cached. The path choice looks it up again only while it is
  the entry after the fetch pointer on the legacy path.
* A first chunk that arrives while a complete entry waits for its compare
  is not cached, so a fill of the next entry can be lost while look-ahead
  lookups keep the set's tag bank busy.
* The victim choice finds neighbouring windows from window address bits
  [7:0], so a neighbour across an 8 KiB boundary is not avoided.
* The victim ranking sees the valid bits at the start of the first chunk's
  cycle, so a way freed later, before the commit, still counts as taken. A
  way that already holds a shorter copy of the window is cleared at the
  commit rather than reused.
* Partial windows left by an eviction take ways until they are replaced.
* The per-uop vtype needed to cut again in cycle 4 is derived there from
  the kept uops.

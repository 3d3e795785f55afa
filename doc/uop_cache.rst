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
entries ahead of delivery and requests the delivery of up to three
consecutive entries per cycle. Each request is checked against the current
tags, and the uops of the taken requests are packed into beats of up to
eight uops that may span entry boundaries. The legacy path fills the cache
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
``lookup_resp_valid_o``  out  logic [3]                        response in the cycle after the lookup
``lookup_resp_o``        out  ``uc_lookup_resp_t`` [3]         FTQ pointer, hit, carried, ways of parts 0 to 2
                                                               and the last part, a hint only
``req_valid_i``          in   logic [3]                        cycle 1, delivery requests in FTQ order,
                                                               contiguous from bit 0, independent of
                                                               ``req_take_o``
``req_i``                in   ``uc_req_t`` [3]                 cycle 1, see section 4.1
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
=======================  ===  ===============================  ================================================

2 Storage
=========

The set index is window address bits [10:5] (window bits [5:0]). Tags,
valid bits, I-cache references, parcel masks and carry flags are flops. Only
the valid bits are reset, and every tag read is gated by its valid bit. The
fields kept for each way are listed below.

===================  =========================================================================
field                content
===================  =========================================================================
addr                 window address bits above the set index
start                entry parcel, -1 when the entry begins with a carried-in instruction
ctx, global_page     privilege, satp mode, ASID and the global bit of the page
vec, entry_vtype,    vector flag and the vtype at both ends of the window
exit_vtype
end_parcel           last parcel of the cached entry
carry_out            the entry ends with the first half of a straddling instruction
cf_mask              parcels where a control transfer ends
jump_mask            parcels where a direct jump (``CF_JUMP``, ``CF_CALL``) ends
iend_mask            parcels where an instruction ends
ic, carried,         I-cache (set, way) of the window's line and, for a carried-in
carried_ic           start, of the previous line
last_part            ways of the window minus one
part, count          place of this way in the window and its uop count (0 to 8)
ends [8]             last parcel of the instruction of each uop of the way
===================  =========================================================================

Data sits in eight banks, one per way. A bank is a ``flu_ram_sp`` of 64
rows by 1,024 bits, which the wrapper builds from four 64 x 256 macros, and
one row holds the 8 uops of one set in 128-bit slots (120 bits of
``uop_t``, the rest zero). Part k of a window holds its uops 8k to 8k+7.
The stored instruction ends let the check of cycle 1 count the uops to keep
in each way, so the bank data of cycle 2 only passes through selects.

3 Lookup
========

Each of the three ports compares the 8 ways of its set in flops and
registers its response, and the range rules below run on the registered
fields of the window. A way matches when it is valid, is not cleared by a
broadcast, fence.i or sfence.vma in the same cycle, and its address, start,
privilege and satp mode equal the request's, with the ASID equal or the
global bit set. A vector window matches only when the request's vtype is
known and equals the entry vtype. A lookup hits when the ways of parts 0 to
``last_part`` all match and the entry's end passes the rules of the
following table, which are checked on part 0.

===========================================  ===============================================
condition                                    outcome
===========================================  ===============================================
end equals the cached end                    full hit
end below the cached end, on an              shortened hit
instruction end
end above the cached end, or inside an       miss
instruction
taken, and no control transfer ends there    miss, so that decode issues its redirect
a direct jump ends at or before the end,     miss, so that decode issues its redirect
other than a taken end
``uop_cache_off`` or ``single_step``         miss
===========================================  ===============================================

A lookup with start 0 also matches the ways of a window cached with start
-1, and its response then sets ``carried``, so that the FTQ can request the
entry after a carry-out with the carried-in start. When both versions of a
window are cached, the response is undefined. Lookup results are hints.
Only the delivery check decides, and it compares the start exactly.

4 Delivery
==========

4.1 Requests
------------

The FTQ presents up to three delivery requests per cycle in FTQ order, with
a valid mask contiguous from bit 0, and ``req_take_o`` returns how many of
them the unit took in that cycle. The FTQ keeps the others and may present
anything in the next cycle, because a request has no stability rule. A
request needs no look-ahead hint, so the first request after a redirect can
arrive in cycle 1. Its fields are given in the following table.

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
==============  ================================================================

When the end is not final and reaches the cached end, the check counts the
end as taken if a control transfer ends there. A redirect to the last parcel
of a window presents the target entry and the carried-in next window (start
-1, ``end_parcel`` 15, ``end_final`` clear) in the same cycle, so a
straddling target keeps the 5-cycle budget (DR-16).

4.2 Pipeline
------------

In cycle 1 each request compares the 8 ways of its set in flops. A way
counts when it is valid, is not cleared by a broadcast, fence.i or
sfence.vma of the same cycle, and is not written or cleared by the commit of
the same cycle. Its address, start, privilege and satp mode must equal the
request's, with the ASID equal or the global bit set. The mask of the
matching ways is known early and decides the take. Requests are taken in
order while the following conditions hold, and the first that fails stops
the take for the cycle:

* the request is valid and the unit is not blocked by a failed check or a
  flush of the same cycle,
* the matching ways of the taken requests are three or fewer,
* no matching way shares a bank with an older request of the cycle or with
  the commit of the cycle,
* the pack buffer has room for 8 uops a way and one entry a request.

The banks of the matching ways are read in cycle 1 at the set of their
request. Later in the cycle the compare finds the ways of parts 0 to
``last_part`` and counts the uops to keep in each way from the stored
instruction ends, and both are registered with the request and its window
fields. In cycle 2 the check applies the range rules of section 3
(without the vtype compare) to the registered fields, and the ways' uops
pass through two selects into the pack buffer, which holds 64 uops and 16
entries. The uops are placed as if every check passed, and the buffer
counts only the entries up to the first failed one, so a failed check does
not lie on the data path. Each entry keeps its record and its uop
count there. The head of the buffer drives ``dlv_o`` from cycle 3. The take
reserves 8 uops a way against the room counted at the start of the cycle,
and the read stage holds the exact count, so three windows of 3, 8 and 1
uops deliver 8 uops per cycle when their ways sit in three banks (see
section 10 for the measured rates).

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

A failed check is found in cycle 2, after the take. The failed entry
gives its record in order, the younger requests taken in the same cycle are
dropped without uops or record, and ``uop_cache_miss_o`` pulses in cycle 2.
From cycle 2 the unit takes no request until ``flush_all_i``, or a
``fetch_flush_i`` that covers the failed entry, arrives. A flush in cycle 2
that already covers the failed entry leaves the unit open. The consumer sends
the failed entry and every younger one to the legacy path and flushes the
unit from the failed entry. A flush drops the covered entries in the read
stage and the pack buffer, and no request is taken in a flush cycle.

4.5 Checks left to the consumer
-------------------------------

The unit checks tags, context, parts and the requested end. The stage in
cycle 4 must also compare ``entry_vtype`` with the tracked vtype when
``vec`` is set, and ``start`` with the carry state left by the previous
entry (-1 after a carry-out, else 0 or the entry's own start). When the end
was not final, the stage checks the final end against the record's masks
with the rules of section 3. A mismatch sends the entry and every younger
entry to the legacy path.

4.6 Shortened hits
------------------

A delivery whose end lies below the cached end keeps the uops up to it.
Its ``carry_out`` is 0, and its ``exit_vtype`` is the vtype set by the last
kept vsetvli or vsetivli, or the entry vtype when none is kept. A full hit
returns the stored carry-out and exit vtype. The vtype of a setter follows
the vtype rules of doc/sequencer.rst (``vill`` for a reserved SEW, LMUL or
zimm bit). When the end final after BP2 lies below the requested end, the
trim stage in cycle 4 cuts again with the same rule.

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
ctx, global_page    first         context of the entry and the page's global bit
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

The entry is committed in the cycle after its last chunk unless one of the
conditions of the following table held on any of its chunks or in the
commit cycle.

===================================================  ======================================
condition                                            reason
===================================================  ======================================
``fault``, a ``CLS_FAULT`` uop, a ROM uop or a       not cached by rule
``vec_returned`` uop
more than 24 uops                                    three ways at most
``ic_valid`` = 0                                     bytes from a miss buffer have no way
vector window with an unknown entry or exit vtype    the tag needs both (an entry with a
                                                     vsetvl is never cached)
``uop_cache_off`` on any chunk                       disabled
broadcast of ``ic`` or ``carried_ic``                inclusion (P10, P11)
fence.i or sfence.vma                                dropped fill buffer (P11, P16)
===================================================  ======================================

A mispredict or a flush does not drop the entry. A new entry may start
loading in the commit cycle, and the commit never waits.

5.3 Commit pipeline
-------------------

The commit is spread over the cycles of the entry so that no cycle holds
the victim choice, the compare and the writes together. The first chunk of
an entry names its set, and in that cycle the victims are ranked and
registered. The steps are given in the following table.

==================  ==========================================================
cycle               step
==================  ==========================================================
first chunk         rank the ways of the set and register the best three
every cycle         compare the set's tags with the window of the entry being
                    loaded or held, and register the ways that hold it (DR-7)
commit (last + 1)   write tags, valid bits and banks of the first
                    ``last_part`` + 1 victims and clear the other registered
                    same-window ways
==================  ==========================================================

The compare of the last chunk's cycle takes a commit of that cycle into
account, so the registered same-window ways are those of the commit cycle.

The rank of a way is its class followed by its place after a pointer that
turns at each commit. A way is avoided when it belongs to one of the last
two commits or holds, in one of the two sets before or after, a window of
the same 2 KiB region (a window up to two before or after the fill's own).
The classes are, in order, free ways not avoided, other free ways, other
ways not avoided, and the rest. A way is free when its valid bit was clear
at the start of the cycle and a commit of the same cycle does not write it.
The ways of three consecutive windows therefore sit in different banks
unless the set's only free ways are avoided ones (DR-2), also when other
fills come between theirs. When a victim
held part of another window, the other parts of that window stay valid but
never hit again, because a check needs every part, until they are replaced
or cleared.

The commit owns its banks in its cycle, and the take leaves requests whose
ways use them for a later cycle, so a commit never waits. A request checked
in the commit cycle finds neither the ways being written nor the ways being
cleared, so a read of a set and way whose commit is in flight misses (C3).

6 Invalidation
==============

The rules of doc/protocol_model.rst apply as in the following table.

====  ==========================================================================================
rule  implementation
====  ==========================================================================================
P10   A chunk whose own or carried (set, way) is broadcast in its cycle is dropped. Windows
      earlier in the legacy path are outside the unit (section 9).
P11   A broadcast of the fill buffer's references drops it and cancels a commit in the same
      cycle. fence.i and sfence.vma do the same. A mispredict leaves it.
P12   Every way compares both its own and its carried reference with every broadcast.
P13   A commit clears the ways holding the same window and entry parcel.
P14   A commit owns the banks it writes in its cycle, and no request that reads them is
      taken in that cycle (section 5.3). A check in the commit cycle misses the ways
      written or cleared.
P15   A delivery request checks the current tags of its set, including a broadcast of its
      own cycle (DR-16). Look-ahead hits are only hints.
P16   fence.i, ``ic_flush_all_i`` and sfence.vma clear every valid bit in their cycle.
====  ==========================================================================================

7 Configuration and events
==========================

``cfg_i.uop_cache_off`` makes every lookup and every delivery check miss and
drops fills, and broadcasts, fence.i and sfence.vma still clear ways.
``context_i.single_step`` makes lookups and delivery checks miss.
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
UniqueWindowPart_A          after a commit, one valid way per window, entry parcel, context
                            and part in that set
CommitNoClear_A,            no commit in a fence.i or sfence.vma cycle
ClearNoCommit_A
CommitOneCycle_A            a commit is not held past its cycle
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
                           with the entry parcel of their PC and the tracked vtype of the merge.
                           Port 2 looks up the next entry of the active path again when it has no
                           mark, because a back-end flush drops the responses in flight, and on the
                           legacy path the entry after the fetch pointer while its mark is a miss.
``req_*``                  ``flu_ftq_path``. Requests are consecutive FTQ entries whose lookup hit
                           and whose end is final, with start -1 for an entry whose lookup set
                           ``carried``. A restart target goes alone with ``end_final`` 0 and end
                           parcel 15, and a target in parcel 15 goes with the carried-in next
                           window (section 4.1).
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
state (-1 exactly when the entry before it ended with a carry-out). The
uops of the failed entry and of every younger entry in the beat are
dropped, and the legacy path refetches from the failed entry. When the
entry before the failed one, or before the first entry of a switch to the
legacy path, ended with a carry-out, the legacy fetch reads that earlier
entry again from parcel 15 (fetch request ``carried``), so that the
aligner forms the straddling instruction for the failed entry. That
earlier entry cannot have retired, because the back end names an entry
only after it has retired a uop of a younger one.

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
``legacy_last_valid_o``  the newest legacy uop is the last uop of its instruction, cleared
                         by ``flush_all_i`` and ``legacy_flush_i``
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
When the final end lies past the cached end, the cached entry holds no
direct jump and no carry-out, and the record passed, the trim stage keeps
the cached uops and reports a split at the parcel after the cached end.
The legacy path then fetches the rest of the entry from that parcel, so
that the first uops of the target still arrive in 5 cycles.

The target is decided with its first uops. Its outcome is reported once,
in the cycle where the stage passes the group that holds the target's last
cached uop or drops a uop of the target, as given in the following table.

===========  ========================================================================
output       meaning
===========  ========================================================================
``done_o``   the target is decided, valid in the transfer cycle of that group
``pass_o``   with ``done_o``, the target passed (also set for a split)
``split_o``  with ``done_o``, the target passed up to its cached end, and the legacy
             path continues from ``split_parcel_o``
``cut_o``    a uop of the target was dropped in this transfer, so the tracker
             continues from ``cut_delta_o`` and ``cut_vstate_o`` (the delta and vtype
             after the last kept uop, or those before the group when none is kept)
===========  ========================================================================

A line invalidation or an I-cache broadcast (``inval_i``) while the target
is active and before its first group leaves fails the target, and the
legacy path delivers it. An invalidation after that group has left no longer
changes the outcome, because the target's uops were read before it and the
legacy path, which restarts at the entry start, would deliver them a second
time. The final end is final before the first group leaves, so a target
never fails after one of its uops has reached the queue
(``NoFailAfterStart_A``). A group held by a full queue stays at the output
unless an invalidation fails its target in the meantime (``OutputHeld_A``).

A switch from the legacy path to the uop cache is refused at an entry whose
lookup set ``carried``, because the aligner reports the carry-out of the
entry before it only with the window of that entry, and at an entry after
one that starts in parcel 15, which may hold no uop.

9.3 Fill former
---------------

The fill former keeps the I-cache (set, way) of every FTQ entry's window
from its fetch response and clears it when a broadcast names it (P10). It
forms a chunk for the entry in slot 0 of each legacy group and one for the
entry that starts after it, and holds them in a four-chunk queue, whose
chunks are also marked by broadcasts of their own or carried reference,
fence.i and sfence.vma while they wait. A chunk written in the cycle of a
broadcast is compared with the registered broadcast in the next cycle.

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
of it in between. The fill former drops the fill of an entry that is a
fusion-suppress refetch, or was marked as a hit by its look-ahead lookup,
because refilling a cached window makes its commit replace the ways that
the next pass over the window is checked against.

A vector uop whose vtype became known inside its entry without a vsetvli or
vsetivli was cracked under a vtype returned by the back end, and its chunk
marks it ``vec_returned``. An entry that starts under a returned vtype is
cached, because every check compares the entry vtype with the known
tracked vtype.

10 Verification
===============

``dv/unit/uop_cache/tb_uop_cache.sv`` holds a window-level model of the
cache written from this datasheet. The model keeps each committed window
with its uops and marks a window uncertain when a commit into its set could
have evicted it, which it decides from the ways taken in the set when the
commit's first chunk arrived, because the replacement choice belongs to the
design. A certain window must pass its check and deliver the model's uops
and record, an uncertain one may fail, and an absent one must fail. The
beat checker follows the model's entries across beats and checks every
slot, entry index, entry end and record. The take count is the design's
choice, and the model checks that it stays within the offered requests and
is zero after a failed check until the flush.

The directed cases are given in the following table.

========================  ==================================================================
case                      stimulus and expected outcome
========================  ==================================================================
cold loop                 two windows filled twice, each delivered once a pass (DR-7)
two ends                  one window cached with two ends, both hit
broadcast                 broadcasts of other lines from lookup to check leave the hit, and
                          one of the window's own line in its check cycle fails it (DR-16)
12 uops                   a window in two ways of different banks
shortened vsetvli         cuts before and after a vsetvli, and an end that is not final
redirect straddle         a zero-uop window at parcel 15 and its carried-in next window
                          requested together without a lookup, both taken in the request
                          cycle and delivered from cycle 3 (DR-16)
commit against read       a refill of a window commits in the cycle of its request, which
                          misses, and the window hits afterwards (C3)
failed later entry        three requests whose middle one is absent: one delivery, one
                          failed record, nothing taken until the flush
bank conflict             two windows of different sets in one bank, taken one a cycle
partial flush             a flush from the second of three buffered entries
disable and single-step   requests fail while either is set
fill rules                ROM, fault, returned vtype, no I-cache way, 25 uops, disabled
reset                     reset in mid-traffic, then a lookup, a request and a fill in the
                          first cycle after it
hot loops                 windows of 3, 8 and 1 uops (head at byte 20), and of 2, 5 and 1
                          uops with four fused pairs, 60 iterations with requests always
                          offered and the output always ready, and the first loop again
                          with six fills of other sets between its second and third
                          window (6.00 uops per cycle without the neighbour rule)
========================  ==================================================================

Random traffic of 30,000 cycles then mixes fills (a sixth of them with
start -1), lookups on three ports, requests after lookup hits (with start
-1 when the response sets ``carried``) and requests without a lookup (a
quarter of them with an end that is not final), broadcasts, fence.i,
sfence.vma, full and partial flushes, ASID changes, disable and
single-step toggles, with the output ready in 70 % of the cycles. The
model takes a lookup at a window start that finds both versions of the
window as undefined.

The results of ``make unit-uop_cache`` with the simulator, on the seeds of
``dv/unit/uop_cache/seeds``, are given in the following table. Failed
checks are mostly requests without a lookup for windows that were never
committed or were cleared.

====  =======  ===========  =======  ======  ==============  =============  ======
seed  checks   lookup hits  commits  uops    hits delivered  failed checks  result
====  =======  ===========  =======  ======  ==============  =============  ======
1     41,231   1,928        2,532    11,636  1,904           3,855          pass
2     41,647   2,403        2,608    13,426  2,158           3,816          pass
3     42,253   3,014        2,878    16,386  2,569           3,733          pass
====  =======  ===========  =======  ======  ==============  =============  ======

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
one uop left. Every other beat holds 8. Four
faults drawn into copies of the RTL (mutants M33, M35, M36 and M37 of
dv/mutants/README.rst) were all killed by this target.

The synthesis estimate of ``make synth-unit UNIT=flu_uop_cache`` at the
2.5 ns clock is given in the following table. The tag flops form one array
of 100,352 bits, which sets the memory limit of synthesis (syn/README.rst,
section Flop arrays). The run was made with a limit of 120,000 bits. The
ports carry the input and output delays of 500 ps of syn/flu.sdc.

=============================  =================================================
item                           result
=============================  =================================================
cells                          855,962, of them 113,778 registers
area                           170,489 um2
worst slack, ideal clock       -178 ps, from ``ic_evict_i`` through the check's
                               way mask and the take to ``req_take_o``
total negative slack           -10,328 ps
worst slack, layout estimate   -238 ps
worst path from registers      -141 ps, read stage through the uop places to
                               the uop buffer
other failing ends             ``ic_evict_i`` to the lane registers (-128 ps)
                               and to the bank enables (-124 ps)
=============================  =================================================

The first run of the same target on this design missed by 1,253 ps, from a
broadcast through the victim choice. The victims were then ranked at the
first chunk, the same-window compare moved a cycle ahead, the take limited
to the early match, the range rule moved to cycle 2, the kept counts taken
from stored instruction ends and the flush counts formed from registers,
over eleven further runs. The best of them missed by 82 ps, with every path
into a register met and the take path from ``req_i`` to ``req_take_o`` the
only failing end, before the neighbour rule of the victims and the records
of the first beat were added. The runs differ by about 100 ps on paths the
design did not change, because synthesis spreads the miss of its worst path
over the others.

11 Known limitations
====================

* The unit misses the 2.5 ns clock by 178 ps (section 10). The take waits
  for the tag compare because it needs the matching ways, so the port path
  from ``req_i`` and ``ic_evict_i`` to ``req_take_o`` can only close
  through a larger budget at the ports than the 500 ps of syn/flu.sdc or a
  take decided from registers. The uop placement of cycle 2 misses by
  141 ps in the last run and met the clock in earlier ones.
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
* The victim ranking sees the valid bits at the start of the first chunk's
  cycle, so a way broadcast in that cycle still counts as taken. A way that
  already holds the same window is cleared at the commit rather than reused.
* Partial windows left by an eviction take ways until they are replaced.
* The per-uop vtype needed to cut again in cycle 4 is derived there from
  the kept uops.

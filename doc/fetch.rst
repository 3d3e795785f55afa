.. ============================================================================
.. fetch.rst
.. ITLB, I-cache, miss buffers and prefetch
.. ============================================================================

========================================
ITLB, I-cache, miss buffers and prefetch
========================================

1 Design
========

The fetch side turns FTQ fetch requests into 32-byte windows. It translates
the request PC in a 48-entry ITLB, reads a 32 KiB, 8-way, virtually indexed
and physically tagged I-cache, and returns one window per transfer in
request order. Misses are filled from the L2 through eight miss buffers and
an AXI4 read master, walks go to the external page-table walker, and a
prefetcher fills lines for FTQ entries ahead of fetch.

The unit is made of the modules listed in the following table. Internal
types, the pseudo-LRU functions and the word parity function are in
``flu_fetch_pkg``.

=====================  ===========================================================================
module                 content
=====================  ===========================================================================
``flu_icache``         F1 select, F2 registers, events, top of the unit
``flu_icache_replay``  replay queue, request acceptance, stop after a fault window
``flu_icache_f2``      F2 tag compare, way select, parity, next window, outcome
``flu_icache_f3``      F3 window register and its invalidation checks
``flu_icache_inval``   held line invalidation, event select, parity repair, broadcast register
``flu_icache_store``   tag, valid, pseudo-LRU, data and parity arrays
``flu_itlb``           48 entries, two lookup ports, walk request and response, sfence.vma
``flu_icache_miss``    eight miss buffers, victim choice, AXI4 AR and R channels
``flu_prefetch``       prefetch translate and probe stages
=====================  ===========================================================================

2 Fetch pipeline
================

2.1 Stages
----------

A request is accepted in the cycle in which ``fetch_req_valid_i`` and
``fetch_req_ready_o`` are high. The stages are listed in the following
table, counted from that cycle.

=====  =========================================================================================
stage  work
=====  =========================================================================================
F1     request select (new request or replay), ITLB CAM on both ports, tag and valid read,
       data macro address for the fetch half and, for a straddling redirect, the other half
F2     macro read, tag compare, tag and data parity, way select, next-parcel select, outcome
F3     window register, ``fetch_resp_valid_o``
=====  =========================================================================================

A redirect accepted in cycle 1 that hits in the ITLB and the I-cache is
valid at ``fetch_resp_o`` in cycle 3. Hits stream at one window per cycle
while ``fetch_resp_ready_i`` is high.

2.2 Replay queue
----------------

Every accepted request enters a four-entry replay queue and leaves it when
its window transfers. The queue keeps three pointers: head (oldest entry
not yet delivered), issue (next entry to send through F1) and tail.
``fetch_req_ready_o`` is high while fewer than four entries are held, and
in a cycle with a flush with ``all`` set, which empties the queue, so a
restart never waits for the queue to drain. A new
request goes straight into F1 when no older entry waits to be issued. It is
always written at the slot named by the tail register, and a flush moves
only the pointers. The arrays are addressed before the flush compares are
known, so a request flushed in its F1 cycle reads them and is dropped at
the F2 register. A request with ``redirect`` set must come with a flush
with ``all`` set or to an empty queue, which an assumption checks.

F2 ends each request in one of two ways. It completes, and the window (or
a fault window) is written into F3, or it fails, and the issue pointer
goes back to the failing entry, which records what it waits for. Requests
younger than it that were already in F1 are not delivered, so windows stay
in request order. The waits are listed in the following table.

===============  ==========================================================  ==============================
wait             cause in F2                                                 released by
===============  ==========================================================  ==============================
none             lost macro read, F3 full, sfence.vma or fence.i in the      at once
                 read cycle, parity error, line installed a cycle ago
walk             ITLB miss                                                   walk response
miss buffer      cache miss, buffer allocated or matching buffer joined      install, error or kill of the
                                                                             buffer
any buffer       cache miss with all eight buffers busy                      any buffer becoming free
===============  ==========================================================  ==============================

The request that was in F1 when an older one failed still passes F2 once.
It starts its own miss or walk there and records the wait, but is not
delivered. Two demand misses therefore overlap.

A walk that ends with a fault, or a burst with an error response, writes
the fault into the waiting entries. The entry is then issued again and
completes as a fault window without a lookup.

2.3 Fault windows
-----------------

A fault window has ``fault`` set and no data. The faults that fetch
reports are listed in the following table. The FTQ sets ``noncanonical`` on
a restart to a non-canonical target and on a request that follows the last
window below the non-canonical range sequentially (doc/ftq.rst, section
4.2), because the 48 address bits of a request cannot show either. A
request is faulted on ``noncanonical`` whether or not ``redirect`` is set.

===================================================  ===================
condition                                            ``fault``
===================================================  ===================
``noncanonical`` request under Sv39 or Sv48          ``FF_PAGE_FAULT``
``noncanonical`` request in M mode or Bare           ``FF_ACCESS_FAULT``
Sv39 address whose bits [47:38] are not all equal    ``FF_PAGE_FAULT``
next window of a straddle at 2^47 under translation  ``FF_PAGE_FAULT``
next window of a straddle at 0 in M mode or Bare     ``FF_ACCESS_FAULT``
walker ``page_fault``, misaligned superpage          ``FF_PAGE_FAULT``
walker ``access_fault``                              ``FF_ACCESS_FAULT``
leaf PPN with any of bits [43:36] set                ``FF_ACCESS_FAULT``
leaf with X or A clear                               ``FF_PAGE_FAULT``
U clear in U mode, U set in S mode                   ``FF_PAGE_FAULT``
RRESP SLVERR or DECERR on either beat of the line    ``FF_ACCESS_FAULT``
===================================================  ===================

After a fault window fetch stops. Younger requests in the queue are
dropped, and later requests are accepted and dropped without a window,
until a request with ``redirect`` set, a flush with ``all`` set, or a
flush whose ``from`` is not younger than the faulting entry.

2.4 Straddling redirects
------------------------

A request with ``redirect`` set whose PC is the last parcel of its window
also reads the first parcel of the next window. When the next window is the
second half of the same line, the other-half macros are read at the same
set. Otherwise the next line is read through the second tag port and the
other-half macros at the next set, and a next line on the next page is
translated through the second ITLB port. The outcome is given in the
following table.

======================================================  ==============  =================
next window                                             ``next_valid``  ``next_fault``
======================================================  ==============  =================
hit, parity clean                                       1               ``FF_NONE``
next page faults in the ITLB (U mismatch, Sv39          1               fault of the page
non-canonical, first page past the non-canonical
range)
miss, ITLB miss, parity error, lost read               0               ``FF_NONE``
======================================================  ==============  =================

A zero ``next_valid`` costs nothing but the saved cycle, because the next
request of the FTQ reads the next window in the usual way. The replay queue
marks the request that follows a redirect to the last parcel, and its reads
from the queue are restart reads (section 4). A next window that missed is
therefore read after its fill as the target itself would be. The second ITLB
port never starts a walk, so a fault that only the walker reports is
delivered with the next window. The port is addressed without the flush
compare of the F1 select. A new redirect request takes it whenever it is
presented, because it comes with a whole flush or to an empty queue, and a
queued request uses the next page stored with it.

2.5 Flush
---------

``fetch_flush_i`` with ``all`` set drops every request accepted before the
flush cycle, in every stage and in the queue. A request accepted in the
flush cycle is kept, because the FTQ presents the restart request in that
cycle. With ``all`` clear, every request whose FTQ pointer is equal to or
younger than ``from`` is dropped, including one accepted in the flush
cycle. ``fetch_resp_valid_o`` is low in a cycle in which the window in F3
is flushed. Walks and bursts in flight are not stopped and still install.

2.6 Backpressure
----------------

F3 is the only window register. A window that completes in F2 while F3 is
full and not leaving fails with no wait and is read again. While the output
stalls, F2 therefore holds the next window in every other cycle, and the
first window after the stall can come one cycle late. The macros are read
in every other cycle of a stall.

3 ITLB
======

The ITLB holds 48 entries in flops, each with a virtual page number, leaf
level (4 KiB, 2 MiB or 1 GiB), ASID, global bit, U bit and a 36-bit
physical page number. A 512 GiB Sv48 leaf is kept as the 1 GiB part that
holds the requested page. A lookup hits when the entry is valid, the page
number matches down to the entry level, and the entry is global or its ASID
equals ``context_i.satp.asid``. In M mode and in Bare mode the address is
not translated and every port returns the virtual page.

Port 0 serves F1, port 1 the next window of a straddling redirect and
port 2 the prefetcher. Every port returns a valid translation, a fault, or
a miss in the lookup cycle. The straddle and the prefetcher have ports of
their own, so that no lookup address waits for the straddle check.

In 48 bits the first page past the non-canonical range reads as the page
at 2^47 under translation and as page 0 without it. A straddle reaches
that page only from the page below, so ports 1 and 2 fault on it, with a
page fault under translation and an access fault without it, and the
prefetcher drops a prefetch of it. Port 0 translates it as usual, because
a demand fetch there is a jump to the canonical page, and the FTQ marks a
sequential request past the range as ``noncanonical`` instead.

Only an F2 miss on port 0 starts a walk, one at a time.
``walk_req_o.satp`` is the context of the fetch. A leaf without fault is
installed into an entry that already maps the page, else into the lowest
free entry, else into the entry named by a round-robin pointer. A faulting
leaf is not installed. ``walk_resp_ready_o`` is high outside reset.

``sfence_valid_i`` clears every entry whose page matches ``sfence_i.addr``
(when ``addr_valid`` is set) and whose ASID matches ``sfence_i.asid``
(when ``asid_valid`` is set). Global entries match an ASID-specific flush
only when ``asid_valid`` is clear. A walk in flight in the sfence.vma cycle
is discarded when its response arrives, and its waiting fetch walks again.
A walk whose ``satp`` differs from the current one when its response
arrives, because a restart changed the context, is discarded in the same
way, and its fault reaches no fetch of the new context. A request whose
lookup was made in the sfence.vma cycle is retried, so the restart request
always sees the flushed ITLB.

4 Cache organization
====================

The I-cache has 64 sets of 8 ways of 64 bytes. The set index is physical
address bits [11:6], which lie inside the page offset, so the virtual
address indexes the cache and no alias can arise. The arrays are listed in
the following table.

====================  ===========================  ==================================================
array                 form                         content
====================  ===========================  ==================================================
tag, per way          64 x 37 flops, 2 read ports  physical address bits [47:12] and even parity
valid                 64 x 8 flops, reset          one bit per way
pseudo-LRU            64 x 7 flops, reset          tree bits per set
data, per way, half   64 x 256 macro (16 macros)   one 32-byte half line per set
parity, per macro     64 x 8 flops                 one parity bit per 32-bit word of the half line
====================  ===========================  ==================================================

The parity bit of each 32-bit word is the XOR of its bits and is written
with the half line in the same fill cycle. The tag parity bit is the XOR of
the 36 tag bits.

The tree pseudo-LRU is touched on every hit in F2 and on every victim
choice. The victim of a fill is the lowest invalid way not promised to
another fill of the same set, else the tree choice among ways not
promised. The ways of the window in F3 and of its next parcel count as
promised, and so do the lines held for a restart, given below.

A restart request is a redirect request or the request after a redirect
to the last parcel (section 2.4). A fill whose victim would be a valid
way waits while a restart request that is taken in F1 or is in F2 reads
the victim's set. A straddling redirect whose next window is in the next
line reads the next set as well. A fill whose victim is an invalid way
goes ahead.

A fill whose victim would be a valid way also waits, in every set, in the
cycle in which a mispredict resolution or a trap-and-redirect (a back-end
restart) transfers at the FTQ, which ``back_restart_i`` gives. The
restart's request reaches F1 in the next cycle, with its whole flush, so
its sets are not yet known in the transfer cycle. Decode redirects and
predictor restarts do not assert ``back_restart_i``, because no latency
bound is given for them. A fill that chose its victim before the transfer
cycle, whose read address is therefore valid at ``axi_ar_valid_o`` in the
transfer cycle or earlier, has already invalidated that way. A line of the
restart that it took misses, and the restart pays the miss.

A restart request that waits in the replay queue holds the lines it is
going to read, which are listed in the following table. A hold ends when
the request completes in F2 or is dropped, and a failed F2 pass with a
new wait replaces the request's holds.

=========================================  =====================================================
line held                                  from
=========================================  =====================================================
the line installed for the request         the install by the miss buffer that the request
                                           waits for
the next line of a straddling redirect     the redirect's failed F2 pass, when the second tag
                                           port hit the next line and the redirect waits for a
                                           miss buffer or for any buffer
=========================================  =====================================================

A fill therefore never evicts a line that a restart needs between the
transfer of a back-end restart, or the tag read of another restart, and the
transfer of its window, nor while the restart waits for the fill of its
other line. A restart that waits for a walk holds no line, so a fill can
evict its lines during the walk. Neither rule holds a fill for ever. The
set guard lasts only for the transfer cycle of a back-end restart and while
a restart request is in F1 or F2. The held lines and the window in F3 take
at most two ways of a set, so with more than two ways a fill waits only for
fills in flight, which end. In a set of two ways (the formal build) the
held lines give way when they and the window in F3 would leave no way to
the fills.

A fill beat writes its macro in the cycle it arrives unless it is held in
the beat register (section 5). A fetch read of that macro in the same cycle
is lost and the fetch retries if it needed that way. No beat is written in
a cycle with a restart read in F1, so a restart never loses its read. A
restart read is a redirect request, issued first or again, or a marked
request after a redirect to the last parcel that is issued from the replay
queue (section 2.4). The filled way is invalid from victim
choice to install, so no hit can see a half-written line. A tag read in
the install cycle sees the installed line, because F2 compares the
registered install with its own set and tag. The second tag port has no
such path, so a next window read in the install cycle gets ``next_valid``
low.

5 Miss buffers and AXI reads
============================

A miss buffer holds one line address, the half that missed, the victim way,
a beat count and the error and kill flags. A demand miss joins a live
buffer of the same line or takes the lowest free buffer. The prefetcher
takes a buffer only while more than two are free, which leaves two for
demand misses. At most one buffer is allocated per cycle, demand first.

A buffer sends its read address when the AR register is free, lowest index
first, once a way of its set is open and its victim does not evict a way
that a restart request in F1 or F2 may hit, nor any valid way in the
transfer cycle of a back-end restart (section 4). In that cycle its victim
way is chosen, invalidated and broadcast if valid, and recorded in the
buffer. The next buffer to send and its set are registered from the next
state of the buffers, so the victim read starts at a register. A buffer killed before it loads its read address frees at
once and sends nothing, even when the kill comes in the cycle it would have
loaded. A buffer whose read address is in the AR register, up to and
including the cycle in which it transfers, ignores a kill and stays live,
because AXI4 cannot take the address back and the L2 returns new data for a
read issued after the invalidation. A line therefore has a second burst
outstanding only beside a killed one. A buffer's flags are
cleared when it frees, so that an allocation only sets its address. The read address fields are listed in the following table.

==========  ==========================================================
field       value
==========  ==========================================================
ARADDR      line address, bit 5 set to the missing half, bits [4:0] zero
ARID        buffer index
ARLEN       1 (two beats)
ARSIZE      5 (32 bytes)
ARBURST     WRAP
ARCACHE     4'b0010
ARPROT      3'b100
==========  ==========================================================

Beats of different IDs may come in any order and may interleave. The first
beat of a burst is written to the missing half, the second to the other
half. A beat that arrives with a restart read in F1 (section 4), or while
an older beat is held, is held in a two-entry beat register. The oldest
held beat is written in the next cycle without a restart read, and no beat
is written in a cycle with one, whatever the run of beats.
``axi_r_ready_o`` is low outside reset only while both entries are full, so
the L2 keeps the next beat on the channel until a cycle without a restart
read has written the oldest one. The ready is taken from the register
alone and does not wait for the F1 select. Beats keep their order. A held
beat counts as arriving in the cycle it is handled, for its write, install,
wake-up and kill. The second beat installs the
tag and sets the valid bit, and the waiting fetches are released. An error
response on either beat stops the writes of the burst, installs nothing,
and gives the waiting fetches an access fault.

6 Prefetch
==========

The prefetcher takes FTQ PCs through ``prefetch_valid_i``,
``prefetch_pc_i`` and ``prefetch_ready_o``. ``prefetch_ready_o`` is high
while a one-entry skid register is empty, so it does not depend on the
ITLB. A PC is translated through ITLB port 2 and probed through tag port 2
in the next cycle. A miss or a fault
drops the PC in translation, and a line equal to the last one probed is
dropped in the probe stage. A probe that misses in the cache and in every
live buffer takes a buffer when one is allowed and no demand miss allocates
in that cycle, else it is dropped. A line is therefore never requested
twice while a buffer for it is live. With ``cfg_i.prefetch_off`` set, PCs are
accepted and dropped. The straddle reads ITLB port 1 and tag port 1, so a
straddling redirect no longer holds back a prefetch.

7 Invalidation and parity
=========================

7.1 Events
----------

The valid bit of a way is cleared by one event per cycle, chosen in the
order of the following table. The same cycle raises ``ic_evict_valid_o``
with the way in ``ic_evict_o``. The victim is cleared and broadcast when its
read address is loaded rather than at install, which is equivalent, because
the way stays invalid and reserved until the install, so no read hits it
and nothing downstream can refer to it.

========  ==============================  =========================================================
priority  event                           when
========  ==============================  =========================================================
1         line invalidation               the cycle after ``inval_valid_i`` transfers
2         fill victim                     the cycle the buffer loads its read address, if valid
3         parity repair                   the cycle after F2 found the error
========  ==============================  =========================================================

``fence_i_i`` clears every valid bit in its own cycle and raises
``ic_flush_all_o`` in that cycle.

7.2 Line invalidation
---------------------

``inval_ready_o`` is high while no invalidation is held, so one can be
taken every other cycle. Applying the invalidation in the cycle after its
transfer is equivalent to applying it at once behind one input register,
and the interface states the order from that cycle on. The ways of the
arriving line are compared in the transfer cycle against its set as the
next cycle reads it, and the match is registered for the lookup cycle. In
that cycle the prefetcher does not probe, because its probe would still
find the line. A straddle reads in that cycle, and F2 drops the cleared way
from the valid bits of both tag reads. A
matching way is cleared
and broadcast. A live miss buffer of the line is killed in the same cycle,
unless its read address is in the AR register (section 5), and an install
by that buffer in the same cycle is suppressed. The killed
buffer takes its remaining beats, writes none of them and frees itself.
Fetches that waited on it are released and make a new request. A fetch
whose tags were read in the transfer cycle or earlier can still deliver the
old bytes. A fetch read in any later cycle misses.

``fence_i_i`` kills every live buffer in the same way.

7.3 Windows in flight
---------------------

A window carries its (set, way) in ``fetch_resp_o.ic`` and, for a next
parcel, in ``next_ic``. A window never leaves F3 in a cycle in which, or
after which, its way was broadcast: F2 drops the way broadcast in its tag
read cycle, F3 is read again when its way is broadcast in the current or the
previous cycle, and a broadcast of the next line clears ``next_valid``.
Downstream units therefore see every window before the broadcast of its
way. A broadcast in the F2 cycle is caught in F3 one cycle later, and the
window is read again and misses, which has the outcome of a miss in F2. F3
matches an invalidation by the line it holds instead of through the tag
read, which is the same test, because the way of a window in F3 still
holds its line. F3 is also read again when a parity repair of its way may
be made in the same cycle. A fill victim is never one of the ways that the
window in F3 holds (section 4).

7.4 Parity
----------

A tag parity error on any valid way of the read set makes the access a
miss. The way is invalidated by a repair event, which also pulses
``tag_parity_error_o``. A data parity error on the hit way fails the access,
the line is invalidated by a repair event with a pulse on
``data_parity_error_o``, and the retry misses and reads the line again from
the L2. One repair is held at a time; an access that finds another error
meanwhile retries until its repair has been made. A parity error in a next
parcel only clears ``next_valid``.

8 Requests that meet
====================

The outcomes where two requests meet on one line, buffer, way or entry are
given in the following table.

=============================================  ===============================================================
case                                           outcome
=============================================  ===============================================================
invalidation and fetch of the line             Read in the transfer cycle or earlier: old bytes may be
                                               delivered. Read later: miss and refetch.
invalidation and busy buffer of the line       Buffer killed, beats drained and discarded, waiting fetch
                                               makes a new request. A buffer whose read address waits
                                               in the AR register is not killed and installs the line.
invalidation and install in one cycle          Install suppressed, buffer killed.
invalidation and fence.i in one cycle          Same as fence.i alone.
fence.i and fill of the same line              Buffer killed; the restart fetch makes a new request, so its
                                               bytes come from a burst sent after fence.i.
victim eviction and hit on the victim way      Window in F2 is read again from F3, then misses. No
                                               victim is taken from the window in F3 or from a line
                                               held for a restart, and no valid way from a set that
                                               a restart request in F1 or F2 reads, nor from any
                                               set in the transfer cycle of a back-end restart
                                               (section 4).
fill beat and fetch read of the same macro     Beat written, read lost, fetch retries. A restart read
                                               holds the beat instead, and ``axi_r_ready_o`` is low
                                               while two beats are held.
two fills of one set                           Different victim ways, because a way promised to a fill is
                                               never chosen again.
install and F2 miss of the same line           F2 joins the installing buffer, which wakes it, so it retries
                                               instead of allocating a second buffer.
install and tag read of the same line          The read hits the installed line.
demand miss and prefetch of the same line      Demand allocates; the prefetch finds the buffer and is
                                               dropped.
sfence.vma and walk in flight                  Response accepted and discarded, fetch walks again.
satp change at a restart and walk in flight    Response accepted and discarded, fetch walks again under
                                               the new satp.
walk response and F2 miss of the same page     F2 retries instead of walking again; an install of a page
                                               already held replaces that entry.
ASID change without sfence.vma                 Entries of other ASIDs do not hit, global entries do.
=============================================  ===============================================================

9 Assertions
============

Each module checks its handshakes and invariants with the project assertion
macros. The main ones are listed in the following table.

===========================  ==============================================================================
assertion                    property
===========================  ==============================================================================
``RespHasRequest_A``         no walk response without an outstanding walk
``BeatHasRequest_A``         no R beat for an ID without a sent burst
``BeatLast_A``               RLAST exactly on the second beat
``ReqStable_A``              walk request held stable until ready
``ArStable_A``               read address held stable until ready
``OneHit_A``                 at most one ITLB entry hits per port
``LineOnce_A``               at most one live buffer per line
``FillWayFree_A``            a victim way is never promised to two fills
``GuardNoEvict_A``           no valid way is evicted from a set that a restart request in F1 or F2 reads
``BackRestartNoEvict_A``     no valid way is evicted in the transfer cycle of a back-end restart
``RestartHeld_A``            a line held for a restart is never a victim unless the held lines give way
``CandidateLowest_A``        the registered next buffer to send is the lowest waiting one
``FreeIsClear_A``            a free miss buffer holds no flags
``HoldWritten_A``            the oldest held R beat is written in a cycle without a restart read
``HoldRoom_A``               a beat is held only while an entry of the beat register is free
``NoFillAtRestart_A``        no R beat is written in a cycle with a restart read in F1
``HoldFullStalls_A``         ``axi_r_ready_o`` is low while both entries of the beat register are full
``KilledSent_A``             a killed miss buffer has sent its read address
``StraddlePage_A``           the second ITLB port holds the next page of a straddling request
``NoDuplicateLine_A``        an install never creates a second valid way of the same line
``InstallIntoEmpty_A``       fills and installs only touch invalid ways
``UniqueTags_A``             no two valid ways of a set hold the same tag
``RedirectRestarts_A``       a redirect request comes with a whole flush or to an empty queue (assumption)
``SkidHoldsOne_A``           the prefetch skid register is full only behind a busy translate stage
``F3IsHead_A``               the window in F3 is the oldest open request
``RespStable_A``             the window held under backpressure does not change
===========================  ==============================================================================

10 Unit test
============

``dv/unit/icache/tb_icache.sv`` drives ``flu_icache`` alone. Its L2 model
returns bursts after a random latency, picks any due burst per beat (so IDs
complete out of order and interleave), returns SLVERR on chosen lines and
reads the memory image when each beat is sent. Its walker model walks
Sv39 and Sv48 page tables that the testbench builds in a PTE memory, and
answers from the tables as they were when the request transferred. Expected
windows come from the testbench's own translation of the request PC and
from the memory image, never from the design. A window may hold any version
of its line from the one current when its request was accepted to the
current one. The checker also keeps the line last delivered from each
(set, way) and flags a way that changes its line without a broadcast, and a
window delivered in the cycle its way is broadcast. It fails a read
address of a line while another burst of the line is outstanding that no
invalidation or fence.i killed. An invalidation kills the bursts whose
read address transferred in its own cycle or earlier, and fence.i those
that transferred before its cycle. It measures the
shortest time from the acceptance of a redirect to its window, which must
be two cycles (accepted in cycle 1, valid in cycle 3), and the hit pass of
the first case, which must stream one window per cycle. It fails when a
swept race never reaches its cycle: a miss in F2 or a tag read in the
install cycle of the line, an invalidation in the last-beat cycle of its
line, an invalidation in the data read of its line, and an eviction in
the tag read of its way.

The cases are listed in the following table.

==================================  =====================================================================
case                                check
==================================  =====================================================================
hits and misses                     64 windows miss then hit; the hit pass streams one window per cycle
straddling redirects                next parcel from the same line and from the next line
random Sv39 traffic                 4 KiB, 2 MiB and 1 GiB pages, redirects, partial flushes, prefetch,
                                    invalidations with stores, output backpressure
Sv48                                512 GiB leaf
ITLB faults                         unmapped, X clear, U page from S, S page from U, A clear, walker
                                    access fault, PPN beyond 48 bits, Sv39 non-canonical, non-canonical
                                    request in S and M mode, second-page faults with a straddle
sfence.vma during a walk            page remapped during the walk; new mapping delivered
ASID switch                         one virtual page mapped to two physical pages under two ASIDs
fence.i during a fill               store and fence.i at three points of a fill of the same line
invalidation racing a fill          store and invalidation 0 to 15 cycles after the read address
eviction with both beats in flight  full set, ninth line with slow beats, hits on the other ways
eight busy buffers and a ninth      six prefetches, two demand misses, a kill, then a ninth miss
AXI error                           access fault, then a clean refetch
tag and data parity                 bit flipped in the tag array and in a data macro model
reset in traffic                    reset with a walk and a fill outstanding, access in the first
                                    cycle after reset
fetch meeting an install            prefetch of a line, fetch of it swept so that it misses in F2 in
                                    the install cycle and reads its tags in it, as a redirect and as
                                    the request after a redirect; one read address and one valid way
                                    per line
kill before the first beat          invalidation of a line a demand fetch waits for; a second read
                                    address, the retried window returns the stored bytes; the
                                    invalidation swept over the last beat, one valid way afterwards
fence.i during a prefetch           store and fence.i while a prefetch of the line is in flight; a
                                    second read address, new bytes after fence.i
kill in the AR register             AR channel held while a demand or prefetch read of a line waits in
                                    the AR register, then an invalidation or fence.i of the line and a
                                    demand fetch; one read address, new bytes
redirect at a fill                  redirect to a cached line from 4 cycles before to 4 after the last
                                    beat of another line's fill, into the same way of another set and
                                    into the same set; a redirect to a cached line while the replay
                                    queue is full of requests waiting for a miss; each accepted when
                                    presented and valid 2 cycles after acceptance
redirect behind a held beat         two redirects to a cached line in consecutive cycles, the first
                                    swept from 2 cycles before to 2 after both beats of another line's
                                    fill into the same way; the second valid 2 cycles after acceptance
redirects in a run of beats         four redirects to cached lines, 1, 2 or 3 cycles apart, inside a
                                    run of back-to-back beats of six prefetched lines that fill the
                                    same way; every redirect window shown is valid 2 cycles after
                                    acceptance
invalidation in a data read         invalidation of a cached line swept around the data read of a
                                    fetch of it
invalidation at the last beat       last beat held in the L2 and released 6 cycles before to 6 cycles
                                    after the invalidation is offered, both counted from the first
                                    beat; a kill in the install cycle, one valid way afterwards
victim at a straddling redirect     a ninth line of the next line's set, whose victim is the next
                                    line, chosen from 2 cycles before to 3 after a straddling
                                    redirect is taken. When it is chosen in the cycle the redirect
                                    is taken or later, the window is valid 2 cycles after
                                    acceptance with its next parcel, and the next line is not read
                                    again
waiting straddling redirect         a straddling redirect whose line is read slowly, its next line
                                    missing or present, and eight prefetches into the next line's
                                    set while it waits. The next line is read once when it was
                                    missing and not at all when present, and the window brings its
                                    next parcel within 4 cycles of the line's last beat
victim at a restart's transfer      a back-end restart to a straddling target with both lines present,
                                    ``back_restart_i`` high a cycle before its flush and request; a
                                    ninth line of the target line's set or of the next line's set,
                                    whose victim is the line the restart needs, becomes due from 3
                                    cycles before to 2 after the transfer cycle. Unless its read
                                    address was valid by the transfer cycle, the window is valid 2
                                    cycles after acceptance with its next parcel and neither line is
                                    read again. Fails if no victim choice was due in a transfer cycle
non-canonical range                 Sv48, a sequential request marked ``noncanonical`` after the
                                    window below 2^47 gives a fault window; straddles from the last
                                    parcel below 2^47 (Sv48) and below 2^48 (M mode) give a page and an
                                    access fault as ``next_fault``, with the page past the range mapped
                                    and in the ITLB
==================================  =====================================================================

11 Timing
=========

The fetch pipeline is timed at 2.5 ns with the constraints of
``syn/flu.sdc``. The results are given in the following table.

======================================  ===========  ==================================================
run                                     worst slack  path
======================================  ===========  ==================================================
``make synth``, paths ending in         -82.9 ps     read-data ID through the look-ahead install to
``u_icache``                                         the invalidation's way match
``make synth-unit UNIT=flu_icache``     -37.6 ps     fetch request through the ITLB port 1 match
                                                     into ``f2_tlb2_q``
======================================  ===========  ==================================================

The unit alone sees its inputs at the 500 ps budget. The first path starts
at the read-data ID input and runs through the install that the
invalidation look-ahead forwards into the registered way match. Before the
prefetcher had ports of its own, the unit run gave -173.7 ps from the new
request's straddle check through the shared tag port and the prefetch's
miss-buffer allocation, and -212.2 ps in an earlier run into the prefetch
register. Whole-block and unit figures move by tens of picoseconds from run
to run. The unit laid out alone meets the clock at both corners (``make
pnr``, ``syn/README.rst``, section 6.1).

.. ============================================================================
.. protocol_model.rst
.. Murphi models of the invalidation protocol
.. ============================================================================

==============================================
I-cache and uop-cache invalidation protocol
==============================================

1 Models
========

The protocol that keeps the I-cache, the miss buffers, the uop-cache fill
buffer and the uop cache consistent with memory is checked by two Murphi
models before its RTL is written. ``dv/murphi/icache_protocol.m`` checks the
messages between these tables, one event at a time. ``dv/murphi/fetch_pipeline.m``
checks the fetch pipeline cycle by cycle, from the tag read to the
fill-buffer commit, together with the tables it reads and writes later.
``make model`` generates each checker with rumur, compiles it with
``gcc -O2 -mcx16`` into ``build/model/`` and fails on any error, invariant
violation, deadlock or unproved liveness property.

Memory contents are tracked as a version number per line. A code write
raises the version of the line, and a line invalidation follows it. An
invalidation or a fence.i is accepted with the version of the line at that
moment, and no table may return bytes of an older version afterwards. Only
the order of versions matters, so every model shifts the versions of a line
down after each step until the oldest live one is zero. Idle fields are
undefined.

1.1 Message model
-----------------

The message model contains the events of the following table. Each event is
one atomic step, and any step may follow any other.

=====================================  ============================================================
event                                  effect
=====================================  ============================================================
fetch start                            a window of a line, with or without a half carried from the
                                       other line, which is read first
fetch read                             hit on the way holding the line, or miss that joins a live
                                       buffer of the line or allocates a free one
critical half                          the waiting fetch takes the bytes of the first beat
prefetch                               allocates a buffer for a line not held, only while the other
                                       buffer is free
fill beat                              one of two beats, with any gap, carrying any version between
                                       the one at request time and the current one
install                                after the second beat, into any way, broadcasting the victim
drain                                  a killed buffer frees itself after its second beat
window to fill buffer                  an unmarked window enters the fill buffer, or leaves unfilled
commit                                 into the way holding the same window and entry parcel, else any
code write                             raises the version of a line
line invalidation                      clears and broadcasts the ways of the line, kills its live
                                       buffer, the waiting fetch retries
parity error                           clears and broadcasts one way (tag or data parity)
fence.i                                clears the I-cache and uop cache, drops the fill buffer, kills
                                       every live buffer, restarts the fetch
sfence.vma                             clears the uop cache, drops the fill buffer, restarts the fetch
mispredict                             restarts the fetch, the fill buffer stays
=====================================  ============================================================

The sizes are one I-cache set of two ways, two lines, two miss buffers, one
fill buffer and one uop-cache set of two ways, with relative versions 0 to 2.
Any way may be the victim of an install, because with two lines in two ways
a policy that prefers invalid ways never evicts a valid line. The fetch is
never abandoned, only restarted, so that its completion can be checked.

1.2 Pipeline model
------------------

The pipeline model advances every register once per rule. Each cycle takes
three inputs: a new window (line 0, line 1 or none), a miss buffer that
completes in this cycle with its victim way, and one outside event (code
write, line invalidation, fence.i, sfence.vma or mispredict). A line
invalidation is applied at the design's timing. It is ordered in its
transfer cycle and held in an input register, and its clears, broadcasts
and kills take place in the next cycle. The ways of that line are exempt
from the invariants for that one cycle, and the assertions on every read
and delivery still apply in it. Its registers are listed in the following
table.

=================  ==============================================================================
register           content
=================  ==============================================================================
tag stage          window after the tag read of cycle 1: sequence, line, hit vector
decode stage       window after the data read of cycle 2, standing for predecode to fusion:
                   sequence, line, (set, way), version, mark
fill buffer        one window loaded from the decode stage, committed in the next cycle
uop cache          two ways: line, I-cache way, version, translation epoch
look-ahead         uop-cache hint after the tag compare, then the bank data read one cycle later
I-cache            two ways: valid, line, version
miss buffers       two: line, version, killed
fetch              running (next sequence), waiting on a buffer, or retrying a window
invalidation       line of the invalidation accepted in the last cycle, applied in this one
=================  ==============================================================================

Windows carry a sequence number modulo 2. The delivered sequence must be
the expected one, so a lost or duplicated window is caught. A redirect
restarts both counts. The uop-cache replacement pointer chooses the way
after the one written last.

2 Properties
============

Both models check the properties of the following table, as invariants
after every step and as assertions inside the steps.

=======================================  =======================================================
property                                 check
=======================================  =======================================================
no stale fetch                           every fetch hit and every critical-half use returns a
                                         version no older than the last accepted invalidation or
                                         fence.i of its line, and every valid I-cache way too
no stale uop-cache hit                   every valid uop-cache way, and every look-ahead delivery
                                         that passes its check, holds such a version
inclusion                                every valid uop-cache way, and the fill buffer,
                                         reference I-cache ways that hold their lines at the
                                         same version (own line and carried line)
ownership                                every unmarked window in flight references ways that
                                         hold its lines; a data read uses a way holding the
                                         window's line
no stale commit                          a commit finds its ways unchanged and its translation
                                         epoch current
uniqueness                               one I-cache way per line, one live buffer per line, one
                                         uop-cache way per window and entry parcel
order (pipeline model)                   windows reach rename in sequence
progress                                 no deadlock (rumur stuttering check), and from every
                                         state a state is reachable in which the fetch is idle
                                         (message model) or running (pipeline model)
=======================================  =======================================================

The progress property is reachability. It shows that no state traps a
fetch, but not that every fair schedule completes it.

3 Results
=========

The results measured by ``make model`` with two checker threads are given in
the following table. Run times depend on the load of the machine.

=====================  ===========  =============  ===========  ======
model                  states       rules fired    run time     errors
=====================  ===========  =============  ===========  ======
``icache_protocol.m``  950,619      10,896,982     105 s        none
``fetch_pipeline.m``   676,184      22,036,112     199 s        none
=====================  ===========  =============  ===========  ======

The pipeline model applied the line invalidation in its transfer cycle
until the invalidation register was added. That version gave 286,728
states and no error. The register more than doubles the states, and the
run stays below five minutes, so nothing else was cut for it.

4 What the models leave out
===========================

The message model leaves out the items of the following table.

=====================================  =========================================================
left out                               consequence
=====================================  =========================================================
translation and the ITLB               sfence.vma only clears and restarts, no page is remapped
more than one set                      the set compare of a broadcast is not exercised
AXI error responses                    the access-fault path of a fill is not checked
two fetch streams                      one demand fetch and one prefetch at a time
look-ahead, loop buffer, disable bits  checked in the pipeline model or not at all
which half the fetch needs             a waiting fetch takes the first beat in every case
=====================================  =========================================================

The pipeline model was cut to finish within five minutes and leaves out the
items of the following table. A first version with a separate predecode
stage, four sequence numbers, a fill-buffer commit delay chosen per cycle
and parity events ran past five minutes without finishing.

=====================================  =========================================================
left out                               consequence
=====================================  =========================================================
carried halves                         checked in the message model only
parity errors                          a parity invalidation is the same broadcast as a line
                                       invalidation of one way, which is checked
beats                                  a buffer completes both beats in one cycle, the
                                       critical half is forwarded at completion
prefetch                               only demand misses allocate buffers
predecode to fusion                    one stage of one cycle, so a mark carried from stage to
                                       stage is not checked separately
fill-buffer collection                 a window is collected in one cycle and committed in the
                                       next, never held longer
stack-tracker cycle of the uop path    the delivery check follows the bank read by one cycle
sequence numbers modulo 2              a lost or duplicated window is caught, a reordering by
                                       two windows is not
decode redirects and the ITLB          not modelled; a mispredict clears every stage
uop-cache replacement                  a round-robin pointer, not any way
=====================================  =========================================================

5 Protocol rules
================

The models pass with the rules of the following table. Each rule is a
decision that the plan left open, or a detail of it. The I-cache, miss
buffer and uop-cache RTL must follow them.

====  ===============================================================================
rule  statement
====  ===============================================================================
P1    A line invalidation takes effect in one cycle: the matching ways are cleared
      and broadcast, every live buffer of the line is killed, and every tag read in
      that cycle or later misses. A tag read made before that cycle may still
      deliver the old bytes, but its window is marked.
P2    The uop cache takes one (set, way) broadcast per cycle. ``inval_ready_o`` is
      low in a cycle in which a miss buffer completes, so an install and an
      invalidation never meet. Priority is install, then line invalidation, then
      parity repair.
P3    A killed buffer keeps its ARID until its last beat, writes no tag or data and
      forwards no bytes. It no longer matches lookups, so the retry of the waiting
      fetch, or a prefetch, may allocate another buffer for the same line.
P4    A fetch waiting on a buffer that is killed retries its tag read from the
      window start (the carried half included).
P5    A fetch may take its bytes from the buffer once the beat holding its half has
      arrived. Such a window carries no (set, way), so it is marked and never fills
      the uop cache.
P6    An install writes tag, valid and both data halves of its victim way in one
      cycle and broadcasts the victim in that cycle, valid or not. Correctness
      does not depend on the victim choice.
P7    A tag read in cycle 1 sees the tags of the end of that cycle: a way broadcast
      in the cycle reads as a miss, and a way installed in the cycle reads as its new
      line.
P8    The data read in cycle 2 excludes every way broadcast in that cycle, and the
      window then misses.
P9    A miss in cycle 2 on the line that a buffer installs in the same cycle retries
      its tag read in the next cycle and allocates no buffer.
P10   A broadcast marks every window past way select that carries the (set, way),
      as its own line or as its carried line, including a window whose carried
      half has been read and whose own line has not. The mark applies in the
      broadcast cycle, so a window leaving decode in that cycle does not enter
      the fill buffer.
P11   A broadcast matching the fill buffer clears it in the same cycle and cancels
      a commit in that cycle. fence.i and sfence.vma in the commit cycle also cancel
      the commit. A mispredict leaves the fill buffer.
P12   A broadcast compares both I-cache references of every uop-cache way, the one
      of its own line and the one of its carried line.
P13   A commit replaces the way holding the same window and entry parcel, if any.
P14   A commit waits while the delivery path reads its target way bank in the same
      cycle. The delivery read has priority.
P15   A look-ahead hit is a hint. The delivery check compares the current tag of the
      hinted way with the entry, and a mismatch sends the entry to the legacy path.
P16   fence.i clears every I-cache and uop-cache valid bit, drops the fill buffer and
      every window in flight, kills every live buffer and suppresses an install in
      its own cycle.
P17   The delivery check of a look-ahead hit fails on a way that a broadcast clears
      in the check cycle.
====  ===============================================================================

5.1 Fetch-side RTL
------------------

The uop cache is not built, so rules P11 to P15 have no RTL yet, and P10
applies to F3 only. The fetch side keeps ``ic_evict_valid_o``,
``ic_evict_o`` and ``ic_flush_all_o`` as these rules need them. The state of
the other rules in the RTL is given in the following table. Each difference
has the outcome of the rule in every case that can be observed.

====  ========  ===================================================================
rule  state     difference
====  ========  ===================================================================
P1    follows   The invalidation is applied in the cycle after its transfer, behind
                one input register, as the pipeline model now applies it.
P2    differs   ``inval_ready_o`` stays high in an install cycle and a kill in that
                cycle suppresses the install, which is the alternative of section
                6.2, with the victim already cleared when its read was sent.
P3    follows
P4    follows
P5    follows   No window is served from a buffer, so none lacks its way.
P6    differs   The victim is cleared and broadcast when its read address is
                loaded, and stays invalid and reserved until the install, so no
                read can hit it and no broadcast at install is needed.
P7    follows   F2 compares the install of the tag-read cycle with its tag. The
                next-window port has no such path and reports no next parcel.
P8    differs   A broadcast in the F2 cycle kills the window in F3 one cycle later,
                and the window is read again and misses.
P9    follows   The miss joins the installing buffer, which wakes it in that cycle.
P10   differs   A window in F3 whose way is broadcast is read again instead of
                marked, so it never leaves in or after the broadcast cycle.
P16   follows
====  ========  ===================================================================

6 Counterexamples and tests
===========================

6.1 Found by the models
-----------------------

The counterexamples of the following table were found by the models as first
written. Each fix is a rule of section 5, and each test is a directed
top-level test to be added to the suite. The outcome of every test is also
checked against the reference model.

====  ======================================  ===========================================  ====================================================
case  counterexample                          fix                                          directed test (stimulus, expected outcome)
====  ======================================  ===========================================  ====================================================
M1    With two lines in two ways and a        Victim any way in the model (P6). No RTL     Fill all eight ways of one set, then miss on a
      victim policy that prefers invalid      change.                                      ninth line of the set while a window of the victim
      ways, no install ever evicted a                                                      line is in decode and its entry is being collected.
      valid line, so a missing eviction                                                    The window is delivered, the entry is not committed,
      broadcast passed the check.                                                          and a later hit of that window comes from the legacy
                                                                                           path.
C1    Pipeline: a window misses in cycle 2    P9                                           Miss on line A, then fetch A again so that its
      in the cycle that the buffer of its                                                  cycle-2 miss coincides with the second R beat of A.
      line installs; it allocates a second                                                 Exactly one AR for A after the first, no second
      buffer, and the line is installed                                                    valid way of A, the window delivered once.
      twice in the set.
C2    Pipeline: a window reads its tags in    P7 (or a retry of a miss on a line           Same as C1 with the tag read in the install cycle.
      the install cycle, misses on the line   installed in the previous cycle, not         One valid way of A, no new AR for A.
      being installed, allocates a buffer     checked)
      in cycle 2 and installs it twice.
C3    Pipeline: a commit replaces the same    P14                                          Loop of two windows cached in the uop cache, then
      window in the way that the delivery                                                  the same window refetched through the legacy path
      path reads in that cycle; the                                                        (single-step off, uop cache re-enabled) so that its
      delivery check sees a matching tag                                                   commit meets a uop-cache delivery of that window.
      and returns corrupt uops.                                                            The delivered uops match the reference model.
C4    Pipeline, invalidation one cycle after  P17, which the RTL already follows. The      A uop-cache entry looked up ahead, and a line
      its transfer. A look-ahead delivery     uop cache's delivery check counts only       invalidation of its line transferred in the cycle
      checks its way in the cycle in which    ways that no broadcast, fence.i or           before the delivery check. The entry goes to the
      the invalidation is applied, finds      sfence.vma clears in that cycle.             legacy path and the new code reaches rename.
      the way still valid and returns the
      old uops after the invalidation was
      accepted.
====  ======================================  ===========================================  ====================================================

6.2 Alternatives rejected
-------------------------

Every rule of section 5 was also removed or replaced by its simplest
alternative, one at a time, and the models were run again. Every run of the
following table failed with the counterexample shown, which confirms that
the checks see the fault. The one alternative that passed is listed after
the table.

====  ===========================================  =========================================  =======================================================
case  alternative                                  counterexample                             directed test (stimulus, expected outcome)
====  ===========================================  =========================================  =======================================================
A1    line invalidation ignores a busy buffer      fetch uses critical-half bytes written     Code store to line A and invalidation of A between
      (P1)                                         before the invalidation                    the AR and the first R beat of A. The fetch retries,
                                                                                              a second AR for A is sent, the new code is executed.
A2    fence.i leaves busy buffers (P16)            stale line installed after fence.i         Store to line A, fence.i while a prefetch of A is
                                                                                              between AR and the last beat. The instructions after
                                                                                              fence.i are the new code.
A3    kill does not release the waiting fetch      fetch takes bytes of a killed buffer, or   Invalidation of A while the demand fetch of A waits
      (P4)                                         hangs                                      for its first beat. The fetch completes with the new
                                                                                              bytes within the watchdog.
A4    window served from a buffer is not marked    unmarked window without an I-cache way     Cold straight-line code, uop cache on. No uop-cache
      (P5)                                         (its entry would fill the uop cache with   fill from the first pass; the second pass fills and
                                                   no inclusion reference)                    then hits; an invalidation of the line after that
                                                                                              clears the entry.
A5    install evicts without a broadcast (P6)      unmarked window whose way now holds        As M1.
                                                   another line
A6    partial window not marked when its           unmarked window whose carried line is      Window B starting with the second half of an
      carried line is broadcast (P10)              gone                                       instruction carried from line A; invalidate A after
                                                                                              the read of A and before the read of B. Entry B is
                                                                                              not committed.
A7    broadcast compares only the own-line way     uop-cache way whose carried line is gone   Cache entry B (with a carried half from A) in the uop
      of a uop-cache way (P12)                                                                cache, then invalidate A. The next fetch of B comes
                                                                                              from the legacy path and starts at parcel -1.
A8    commit into any way (P13)                    two uop-cache ways hold one window         Cold loop of two windows, uop cache on, both entries
                                                                                              marked miss before the first commit. Each window is
                                                                                              delivered once per iteration; uop-cache hit count per
                                                                                              iteration equals the window count.
A9    tag read ignores a broadcast of its cycle    data read from a way holding another line  Install into way W of set S in the cycle a fetch of
      (P7)                                                                                    the old line of W reads its tags. The fetch misses
                                                                                              and refetches; rename sees the old line's code.
A10   data read ignores a broadcast of its cycle   unmarked window whose way now holds        Line invalidation of A in the cycle a window of A is
      (P8)                                         another line                               in its data read. The window misses and is refetched.
A11   fill-buffer load ignores a broadcast of its  fill buffer references an invalid way      Line invalidation of A in the cycle a window of A
      cycle (P10)                                                                             leaves decode. No commit of that entry.
A12   commit ignores a broadcast of its cycle      uop-cache way not in the I-cache           Line invalidation of A in the cycle the entry of A
      (P11)                                                                                   commits. No uop-cache hit on A afterwards.
A13   fence.i does not cancel a commit of its      uop-cache way not in the I-cache           fence.i in the cycle the fill buffer commits. No
      cycle (P11)                                                                             uop-cache hit after fence.i before a new fill.
A14   sfence.vma keeps the fill buffer (P11)       uop-cache way from an older translation    Remap the page of a window with a store and
                                                                                              sfence.vma while its entry is in the fill buffer.
                                                                                              The code of the new page is executed.
A15   invalidation accepted in an install cycle    killed buffer installs its line            Line invalidation of A in the cycle of the second R
      (P2)                                                                                    beat of A. No valid way of A afterwards, or the new
                                                                                              bytes.
A16   delivery uses the look-ahead hint without    uop-cache delivery of bytes older than an  Look up entry A ahead, then invalidate A before its
      the tag check (P15)                          accepted invalidation                      delivery. Entry A is delivered by the legacy path
                                                                                              with the new code.
A17   a killed waiting fetch is not retried in     read of a killed buffer's bytes            As A3.
      the pipeline (P4)
====  ===========================================  =========================================  =======================================================

Two alternatives pass. In the first, a killed buffer still blocks a new
request for its line until its last beat. It passes the message model
(26,695 states at relative versions 0 to 1) and is slower for the retried
fetch but equally safe. In the second, the line invalidation stays ready in
an install cycle and the install of a buffer it kills is suppressed, but the
victim way is still cleared and broadcast. It passes the pipeline model
(290,088 states, 14,485,024 rules fired, 140 s) and may replace P2. Without
the victim clear it fails with the counterexample of the following table.

====  ===========================================  =========================================  =======================================================
case  alternative                                  counterexample                             directed test (stimulus, expected outcome)
====  ===========================================  =========================================  =======================================================
A18   install suppressed by a kill in its cycle,   the broadcast of the victim makes a        Line A cached in way W, a fill of line B chooses W,
      victim left valid                            window of the victim's line miss while     and an invalidation of B arrives in the cycle of its
                                                   that line stays valid, and the refill      last beat while a window of A is in its data read.
                                                   installs it a second time                  One valid way of A afterwards, no second AR for A
                                                                                              while A is valid.
====  ===========================================  =========================================  =======================================================

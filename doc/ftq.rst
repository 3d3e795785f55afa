.. ============================================================================
.. ftq.rst
.. Fetch target queue and redirect control
.. ============================================================================

=======================================
Fetch target queue and redirect control
=======================================

1 Design
========

The fetch target queue (``flu_ftq``) holds the 64 windows that the
predictor has chosen and that have not yet retired. The predictor writes up
to three entries per cycle at the tail, fetch and prefetch read them in
order, the aligner and the uop-queue output read them for entry bounds and
PC rebuild, and retirement frees them from the head after training the
predictor. The queue also owns every flush. It takes the back-end
resolution, retire and trap-and-redirect ports and the decode redirect,
picks one flush per cycle, cuts and truncates the queue, restarts the
predictor and fetch at the new target and drives the flush and restore
outputs of the other units.

The unit is made of the nine modules in the following table. The store
keeps the entry fields in flops with per-slot write enables, since up to
eight writers can land in one cycle. Internal types and pointer helpers are
in ``flu_ftq_pkg``.

=================  ==========================================================
module             holds
=================  ==========================================================
``flu_ftq``        head, retire and tail registers, port handshakes, entry
                   read-port map, the other modules
``flu_ftq_flush``  flush select, override pick, restart target, registered
                   restart, flush, restore, context, fence and vtype outputs
``flu_ftq_cut``    decode quiet, correction takes, the cut record, decode
                   branch, sequencer checkpoint and untrain writes
``flu_ftq_tail``   allocation, next tail and next retire pointer
``flu_ftq_train``  training pick, training register and next head
``flu_ftq_store``  entry fields and the combinational read ports
``flu_ftq_fetch``  fetch and prefetch request registers
``flu_ftq_path``   delivery path of each entry (section 10)
``flu_ftq_loop``   FTQ side of the loop buffer
=================  ==========================================================

Every output to another unit comes from a register, except the read ports,
``bp_alloc_ready_o`` and ``bp_alloc_ftq_o``. A flush accepted in cycle 0
changes the queue at the edge that ends cycle 0 and shows at the outputs in
cycle 1.

2 Entries
=========

Each entry describes one 32-byte window from its start parcel to its end
parcel. Its fields, and the writers of each, are listed in the following
table.

==================  ======  =====================================  =========================================
field               bits    written by                             meaning
==================  ======  =====================================  =========================================
window              43      allocation                             window address (pc[47:5])
start               4       allocation                             first parcel of the entry (pc[4:1])
end_parcel          4       allocation, BP1, BP2, cut              last parcel that belongs to the entry
taken               1       allocation, BP1, BP2, cut              entry ends in a taken control transfer
cf                  3       allocation, BP1, BP2, cut              type of the transfer at ``end_parcel``
target              48      allocation, BP1, BP2, cut              predicted next PC
final               1       allocation (0), BP2 (1), cut (1)       end is final, reset flop
ckpt                117     BP1, BP2                               history and RAS checkpoint (``bp_ckpt_t``)
meta                64      BP1, BP2                               predictor meta for training
vstate, sp_delta    25      sequencer checkpoint                   vtype state and stack delta at entry start
branch mask         16      allocation (0), decode                 parcels where decode found a transfer end
mispredict          1       allocation (0), resolution             entry was cut by a mispredict
mispredict parcel   4       resolution                             last parcel of the mispredicted branch
train               1       see section 4.3                        entry has something to train, reset flop
==================  ======  =====================================  =========================================

A cut is the rewrite of an entry at a control transfer by a decode redirect
or a mispredict resolution. Every write names its entry by pointer and is
dropped when the entry is not live, that is, not between the head and the
tail. The data fields are not reset. Only ``final`` and ``train`` are reset.

3 Pointers
==========

Pointers are ``ftq_ptr_t``, a 6-bit slot index and a wrap bit. The queue
keeps the pointers in the following table.

==========  =========================================================================
pointer     position
==========  =========================================================================
head        oldest entry not yet freed
retire      one past the youngest retired entry
tail        next entry to allocate, given to the predictor as ``bp_alloc_ftq_o``
fetch       next entry to load into the fetch request register
prefetch    next entry to load into the prefetch register, never behind fetch
==========  =========================================================================

The queue holds tail - head entries, 0 to 64, with head <= retire <= tail.
Pointer order is always taken as the distance from the head. The package
function ``ftq_older`` cannot order two pointers a whole depth apart, which
head and tail are when the queue is full.

Pointers from the ports arrive late in the cycle, so the queue orders them
by compares and never subtracts the head from them. A port pointer is live
when, read as a 7-bit number, it is at or above the head and below the
tail, or either of the two when the tail has wrapped below the head.
Whether it has wrapped is found from the registered pointers. Two port pointers
are ordered by comparing each one with the head and then with each other,
where a pointer below the head ranks above every pointer at or past it.
Both give the same result as the distance from the head.

4 Operation
===========

4.1 Allocation and corrections
------------------------------

``bp_alloc_ready_o`` is high when the first trap-and-redirect has been
taken, at least three entries are free and no flush request is present in
the cycle. Any valid resolution of kind ``RES_MISPREDICT``, trap-and-redirect,
decode redirect (outside the cycle given in section 5.2) or overriding BP1
or BP2 update counts as a flush request, whether or not it takes effect. An
allocation takes the entries at tail, tail + 1 and tail + 2 for the valid
bits of ``bp_alloc_valid_i``, which must be contiguous from bit 0. The
three slots past the tail are written with the allocation data in every
cycle with room for three entries, whether or not the allocation is taken,
because the valid bits wait for the overrides. Only the tail decides which
of them become live.

A BP1 update rewrites the prediction, checkpoint and meta of its entry. A
BP2 update does the same and sets ``final``. The data of each slot is
selected by the pointers and valid bits of the update ports alone, because
valid updates name distinct entries. Whether an update is taken depends on
its liveness and on the cuts of the cycle, and it gates only the write
enable. An overriding update also
truncates the queue after its entry (section 5). The aligner and the output
stage see ``final_end`` = 1 only for a live entry whose final flag is set.
The check uses the whole pointer, because a stale pointer can name the slot
of a live entry with the other wrap bit.

4.2 Fetch and prefetch
----------------------

The fetch request register presents one entry per transfer, in order, with
``pc`` = window and start parcel. When fetch has caught up with the tail,
the register loads straight from the first allocation of the cycle, so the
request appears in the cycle after the allocation. In the cycle after a
back-end or decode flush is accepted, the register holds the restart
request: ``pc`` = target, ``redirect`` = 1, ``ftq`` = the new tail, which
the predictor's first allocation of that cycle will take. This is the same
cycle in which ``bp_restart_valid_o`` is high, so the restart adds no stage
to the redirect path. The restart request is made even when the queue is
full. Its entry is written once room is free, and ``final_end`` stays 0
until then. The uop-cache requests of the restart wait for that write
(section 10.1).

``noncanonical`` is set on a restart request whose 64-bit target does not
extend bits [47:0] in the translation mode of the new context. That is the
case when bits [63:48] are not zero in M mode or Bare, bits [63:38] are not
all equal under Sv39, or bits [63:47] are not all equal under Sv48. ``pc``
still carries bits [47:0], and fetch turns the request into a fault.
``carried`` is always 0.

Sequential fetch can run past the last window below the non-canonical
range, which is the window below 2^47 under translation and the window
below 2^48 in M mode or Bare. The next window has no address in the 48 bits
that the queue keeps, where it reads as the bottom of the upper half or as
address 0. The queue therefore keeps a hole flag per entry and sets
``noncanonical`` on the fetch request of every entry whose flag is set. The
flag is written with the allocation data. The first entry after a back-end
or decode restart takes the restart's ``noncanonical``, and any other entry
is flagged when the entry before it is not taken, ends at parcel 15 and
lies in the last window below the range. The flag of the next entry to
allocate is kept in a register, which the last restart, override or
allocation sets from registered state and the predictor's data. A decode restart
that is not taken and whose target is the first address past the range
(2^47, or 0 without translation) is non-canonical as well. Under Sv39 the
range starts at 2^38, which the ITLB finds from bits [47:38], so only a
crossing of 2^47 is flagged there and it cannot happen from canonical
code. Entries with the flag set are never prefetched and count as
uop-cache misses (section 10.2), so that they are fetched and fault.

The prefetch register presents the start PC of entries at or after the
fetch pointer, one per transfer, and passes over entries with the hole flag
set. A truncation withdraws a fetch or prefetch request for a dropped entry
without a transfer. A back-end or decode flush replaces the fetch request
with the restart request and withdraws the prefetch request. A loop-buffer
lock withdraws a fetch request held for the lock entry or a later one, and
the fetch pointer returns to that request's entry, because the replay
delivers and frees those entries while the legacy path waits for the lock's
flush. When both paths of a restart end with a legacy-path flush, a
carried-in window request that fetch still holds is withdrawn in the flush
cycle, because the I-cache keeps a request taken in the cycle of a flush
and the entry would then be fetched twice. The resume or the switch to the
uop cache that comes with that flush empties the request register in the
same cycle. A restart request is never
withdrawn. A lock can come in the cycle that shows the restart request of a
decode restart, and the first request that fetch takes after a whole flush
must be its restart request. Fetch is ready in the cycle after a whole
flush, so the request is taken then and the lock's second path flush drops
what it fetched.

The path choice's fetch allow and the overrides arrive late. The fetch
pointer after a truncation is therefore formed for each update port and for
both outcomes of the fetch step, the prefetch step for both the prefetch and
the fetch pointer, and the pointer after a restart for each flush source,
and the late signals select among them.

4.3 Retire and training
-----------------------

``retire_ftq_i`` moves the retire pointer to one past the named entry. The
named entry must lie between the retire pointer and the tail and must have
been sent to fetch or the uop cache or taken by a loop-buffer replay.
Retired entries are freed from the head in order.

An entry has something to train when any prediction written to it had a
control transfer or a taken end, decode found a transfer in it or it was
cut. Training takes two cycles per entry, pipelined at one entry per
cycle. In the pick cycle the oldest retired entry with something to train
is chosen from the registered train flags, and the retired entries older
than it, which have nothing to train, are freed. The picked entry becomes
the head. In the read cycle its record is copied into the training
register, which drives ``bp_train_o``, and the entry is freed, while the
next entry is picked. The record holds the entry as written up to the
start of the read cycle. While the training register waits for
``bp_train_ready_i``, the picked entry stays at the head and no other entry
is picked. ``retire_ready_o`` does not depend on the training port.

A trap-and-redirect of kind ``RDR_TRAP``, ``RDR_FENCE_I`` or
``RDR_SFENCE_VMA`` that names a live entry clears its train flag. When the
entry is picked in that same cycle, the read cycle frees it without
training. An entry named this way after its pick cycle is still trained.

The training record is built as follows.

=================  ==============================================================
field              source
=================  ==============================================================
pc                 window and start parcel
end_parcel         entry end after all corrections and cuts
taken, cf, target  entry prediction after all corrections and cuts
branch_mask        parcels where decode reported a transfer end
mispredict         entry was cut by a mispredict resolution
mispredict_parcel  last parcel of the mispredicted branch
ghist, meta        from the last BP1 or BP2 update
=================  ==============================================================

4.4 Read ports
--------------

``align_info_o`` (4 ports) and ``out_info_o`` (6 ports) return
``ftq_info_t`` for their pointer in the same cycle. ``start`` is the start
parcel as a non-negative offset. ``refetch_vstate_o`` and
``refetch_sp_delta_o`` return the sequencer checkpoint of the entry named by
``refetch_ptr_i`` for a legacy refetch from the entry start. Writes become
visible at the read ports in the cycle after the write.

5 Flushes
=========

5.1 Priority
------------

One flush takes effect per cycle. The sources, from highest to lowest
priority, and their effect are given in the following table.

=================  =====================  ============  =====================================================
source             new tail               restart       outputs in the next cycle
=================  =====================  ============  =====================================================
trap-and-redirect  retire pointer after   target,       ``flush_all_o``, ``fetch_flush_o`` all,
                   a retire in the same   apply = 0     ``restore_valid_o``, ``context_o``, ``fence_i_o`` or
                   cycle                                ``sfence_valid_o`` by kind, ``backend_redirect_o``
resolution,        entry + 1              target,       ``flush_all_o``, ``fetch_flush_o`` all,
mispredict                                apply = 1     ``restore_valid_o``, ``backend_redirect_o``
decode redirect    entry + 1              target,       ``fetch_flush_o`` all, ``decode_redirect_o``
                                          apply = 1
BP2 override       entry + 1              none          ``fetch_flush_o`` with ``from`` = entry + 1
BP1 override       entry + 1              none          ``fetch_flush_o`` with ``from`` = entry + 1
=================  =====================  ============  =====================================================

A decode redirect passes its ``stale_start`` on with the restart, and the
other sources send it as 0. A flush source whose entry is not live is
ignored and does not count in the priority. An override of the youngest entry drops nothing and raises no
``fetch_flush_o``. In a full queue its ``from`` pointer would lie a whole
depth from the head, where ``ftq_older`` cannot order it. In a cycle with a trap-and-redirect, no BP1 or BP2 update is
applied. With a resolution or decode cut, only updates to entries older
than the cut entry are applied. An override does not limit the updates of
its cycle, because BP2 sends valid updates only up to its overriding entry
and a BP1 update beside a BP2 override names an entry that the override
drops, where the write is never read. In a cycle with any flush, allocation
is refused, and decode transfer reports are applied
unless the flush is a trap-and-redirect. The predictor restarts itself after
its own override, so the queue sends no restart for it.

The predictor's valid bits and overrides arrive late in the cycle. The new
tail of every update port, its clamp of the retire and head pointers and
its truncation of the fetch and prefetch requests are therefore formed in
parallel, and a one-hot pick of the winning override selects them at the
end. The back-end and decode sources are selected without the overrides.
The pick is formed in two steps. A rank orders the live overrides among
themselves, and a back-end or decode flush then clears it. The new tail,
the retire clamp, the request truncation and the cut of the path choice
are selected by the rank, because a back-end or decode flush takes
precedence over them wherever they are used.

``restore_vstate_o`` and ``restore_sp_delta_o`` echo the redirect's or the
resolution's ``vstate`` and ``sp_delta``. ``context_o`` takes ``priv``,
``satp`` and ``single_step`` of every trap-and-redirect and holds them.
``sfence_o`` holds the address bits [47:0], ASID and both valid flags of the
last ``RDR_SFENCE_VMA``. A ``RES_VTYPE`` resolution is never a flush. It is
forwarded as ``vtype_return_valid_o`` with its ``vstate.tag`` and
``vstate.vtype`` in the next cycle, also when a flush takes effect in its
cycle, because the vsetvl's entry may already be freed. A return in the
cycle of a trap-and-redirect is therefore forwarded with the restore, and
the sequencer applies the restore first. A return whose vsetvl is older than
the redirecting entry updates its kept value, and one whose vsetvl is
younger finds its tag freed by the flush (doc/sequencer.rst, section 3.3).

5.2 Cycles
----------

The cycles of a back-end redirect are given in the following table. Cycle
0 is the cycle in which the port transfers.

=====  ===================================================================================
cycle  action
=====  ===================================================================================
0      The flush source is selected and the checkpoint and branch mask of the named
       entry are read. The queue is cut and truncated at the closing edge, and
       allocation is refused.
1      ``bp_restart_valid_o``, ``flush_all_o``, ``fetch_flush_o``, ``restore_valid_o``
       and the restart fetch request are presented. The predictor runs BP0 on
       ``bp_restart_o.pc`` and may allocate at ``bp_restart_o.next_ftq``.
2      The fetch of the restart request reads the I-cache. The next entry can be
       requested.
=====  ===================================================================================

A decode redirect follows the same cycles without ``flush_all_o``. A unit
that sees ``fetch_flush_o`` with ``all`` = 1 and the restart request in the
same cycle applies the flush first. Decode redirects and decode transfer
reports that arrive in cycle 1, while ``fetch_flush_o.all`` is high, come
from the flushed path and are ignored.

5.3 Cut and restart content
---------------------------

A mispredict resolution names the first parcel of the branch and its
length. Its last parcel is ``offset + len32``, which is 0 for a 32-bit
transfer at offset -1. The
entry takes this end, ``taken``, ``cf`` and bits [47:0] of ``target``, and
is marked mispredicted. The restart return address is the PC after that
parcel, window + 2 x (end + 1). The window is read by the resolution's
pointer late in the cycle, so its increment takes the carries from a
prefix tree. A decode redirect gives its end, taken, cf, target and return
address directly.

The restart checkpoint is the one of the entry named by the flush. A
trap-and-redirect without ``ftq_valid`` takes the checkpoint of the youngest
live entry, and zero when the queue is empty, as after reset.
``next_ftq`` is the new tail.

6 Requests that meet
====================

The outcomes where requests meet in one cycle are listed in the following
table.

========================================  ===================================================================
case                                      outcome
========================================  ===================================================================
trap-and-redirect and resolution          The redirect takes effect. The resolution is dropped and raises no
                                          event.
resolution for an entry that is not       Protocol violation, asserted. The resolution is dropped and raises
live                                      no event.
trap-and-redirect and retire              The retire is applied first. Retired entries stay for training and
                                          the new tail is the retire pointer after the retire.
resolution and decode redirect            The resolution takes effect. The decode redirect is dropped.
decode redirect and override              The decode redirect takes effect. Updates to entries older than the
                                          cut entry are applied.
BP2 and BP1 override                      The BP2 override takes effect. The BP1 update names a younger entry,
                                          which the override drops.
allocation and any flush request          The allocation is refused by ``bp_alloc_ready_o``.
retire and a read of the retired entry    The read returns the entry until it is freed.
resolution naming a retired entry         Protocol violation, asserted. The retire pointer is not moved back
                                          to the cut.
========================================  ===================================================================

7 Reset
=======

In reset every entry is free, all pointers are zero, the request and
training registers are empty and all pulses are low. ``resolve_ready_o``,
``retire_ready_o`` and ``redirect_ready_o`` follow ``rst_ni``, so they are
low in reset and high in every cycle after it. After reset the unit is idle
and ``bp_alloc_ready_o`` is low until the first trap-and-redirect. A
resolution or retire before it is a protocol violation. ``context_o`` resets
to M mode, Bare translation and single-step off.

8 Assertions
============

The unit checks the rules in the following table with concurrent
assertions.

==========================  ================================================================
assertion                   rule
==========================  ================================================================
ResolveInQueue_A            a mispredict resolution without a trap-and-redirect in its cycle
                            names a live entry
ResolveNotRetired_A         a mispredict resolution that cuts names an entry not retired,
                            counting a retire in the same cycle
RetireAllocated_A           a retire names an entry between the retire pointer and the tail
                            that has been sent to fetch or the uop cache or taken by a
                            loop-buffer replay
RedirectAfterRetire_A       a trap-and-redirect that names an entry comes after the retire
                            of every older entry, counting a retire in the same cycle, except
                            the entry just before one named with offset -1
StartedBeforeBackEnd_A      no resolution or retire before the first trap-and-redirect
RetireInQueue_A             head <= retire <= tail
UsedInDepth_A, AllocRoom_A  occupancy within the depth, room for three on allocation ready
TrainStable_A               a training record holds until it is taken
FetchReqStable_A,           a request holds until taken, unless a flush or a loop-buffer
PrefetchStable_A            lock withdraws it
RestartWithFetch_A          the restart and its fetch request appear in the same cycle
CutWithoutAlloc_A,          an override cut never meets an allocation, and at most one
CutOneHot_A                 override cut is picked
OneWriterPerSlot_A          at most one allocation, correction or cut per slot and cycle
OneCorrectionPerSlot_A      valid updates of one cycle name distinct slots, taken or not
AllocContiguous_A           allocation valid bits are contiguous from bit 0
LiveResolve_A,              the compare forms of liveness and order, the per-source restart
LiveDecode_A, CutFetch_A,   pointer and the prefix increment agree with the distance from
CutPrefetch_A,              the head and the plain increment
DecodeRetireClamp_A,
RestartNext_A,
WindowIncrement_A
==========================  ================================================================

9 Unit test
===========

The testbench (``dv/unit/ftq/tb_ftq.sv``) drives the queue from small
models of the predictor, the fetch consumer, decode, the sequencer and the
back end, and checks every output against a queue model kept in the
testbench. The model is written from the rules of this chapter and numbers
entries by sequence number, not by DUT pointer. The predictor model
allocates zero to three windows per cycle, sends BP1 corrections one cycle
and BP2 updates two cycles after allocation, overrides at random and
restarts itself after an override. The back-end model retires, resolves,
returns vtypes and redirects, within the protocol, with rates that change
every 1,000 cycles. Ready inputs are random.

The model checks, in every cycle, the input readies, ``bp_alloc_ready_o``
and ``bp_alloc_ftq_o``, every registered flush, restart, restore, context,
fence, sfence, vtype and event output, the order and PC of every fetch
request taken, the content of every training record taken, all ten info
read ports (live entries field by field, free pointers for ``final_end`` =
0) and the refetch port. Prefetch is checked more loosely, since each
prefetch PC taken need only be the start PC of an entry the model holds. Fetch and training
must make progress within six cycles while they have work and their ready
is high.

Each run lasts 20,000 cycles with a reset in mid-traffic, a redirect in the
first cycle after each reset and a drain at the end. The run fails unless
each of the following was reached at least once: a resolution and a
trap-and-redirect in one cycle, a retire and a trap-and-redirect in one
cycle, a resolution for an entry that is not live (with its assertion
switched off for that cycle, since it breaks the protocol), a full queue,
three allocations in one cycle, a BP2 override, a BP1 override, a BP2 and a
BP1 override in one cycle, a decode redirect, a decode redirect for an entry
that is not live, a resolution and a decode redirect in one cycle, a decode
redirect beside a predictor update, a retired fence.i or sfence.vma entry
left untrained, a reset in mid-traffic, a redirect in the first cycle
after reset, a sequential fetch past the non-canonical range (also one
loaded straight from its allocation and one behind a BP2 override that
falls through), a not-taken decode restart to the first address past the
range and a vtype return in the cycle of a trap-and-redirect.

The model flags an entry past the range from its own entries: a restart
target takes the expected ``noncanonical`` of its restart, and any other
entry is flagged when the entry before it is not taken, ends at parcel 15
and the entry's PC is 2^47 under translation or 0 without it. Windows a
few windows below 2^47 and 2^48 are allocated, predicted and overridden at
random, so that the predictor model runs into the range. Every fetch
request is checked for ``noncanonical``, and a prefetch of a flagged entry
fails. The counts of these and of ignored decode redirects,
non-canonical restarts, vtype returns, trained entries and restarts into a
full queue are printed.

The test runs on seeds 1, 2 and 3 (``dv/unit/ftq/seeds``) in the simulator
with four-state values and assertions on, and builds and runs under
Verilator with ``--binary --timing --assert``. The seed reaches the
testbench through the simulator's seed option or the ``+seed=N`` argument.

The uop cache is enabled in about half of the 1,000-cycle phases of the
random run. It is disabled in every cycle that drives a trap-and-redirect
or a mispredict, so that every back-end restart runs on the legacy path
alone, because no uop-cache model answers the path choice here. The
testbench checks that the path choice never leaves the legacy path, sends no
uop-cache request and no legacy flush. Restarts with a uop-cache model are
run by the path testbench and the top-level tests (section 10.5).

``uop_cache_miss_o`` is compared in every cycle of the random run and the
directed cases with a value that the testbench forms by the rules of
section 10.3. A count falls due for every fetch request taken while both
paths do not run, other than a carried resume, and, when a directed case
fails a restart target while both paths run, for every request taken since
that restart. Each needs the uop cache enabled and single-step off in the
context of the last trap-and-redirect before the request's cycle. The
value is high when a count falls due or one waits, and a second count
waits for the next cycle. The random run fails unless it has seen the
event, requests taken with the uop cache disabled by its phase, disabled
for a back-end flush and enabled under single-step, and a counted restart
request.

After the random run a directed case resets the queue, starts it with a
trap-and-redirect and allocates eight sequential windows, of which the
first four are fetched, so that the I-cache holds the request of entry 3.
The loop buffer then locks at that entry, takes entries 3 to 5 in the next
cycle, and entry 5 is retired in the cycle after. The case checks that the
lock withdraws the held request, that no request is sent during the
replay, and that after the exit fetch resumes at entry 6. A second
directed case locks at the entry of a decode restart in the cycle that
shows its restart request, while the I-cache refuses the request. It
checks that the request stays, that it is the only request taken during
the replay, and that the request after the exit is an ordinary request for
the lock entry. The queue's assertions, among them RetireAllocated_A and
FetchNotPastTail_A, run throughout.

Three further directed cases turn the uop cache on. In the first, a
trap-and-redirect to parcel 15 runs both paths, the uop cache takes both
head requests and the I-cache holds the fetch request of the carried-in
window, whose check then fails. The case checks that no request is offered
in the flush cycle, in which the request is withdrawn, that fetch then
requests the window once, from its start, and that the miss event comes
once, for that request. In the second, the queue is filled one window per cycle
until allocation stops at 62 live entries, and
a mispredict of the youngest entry restarts both paths with two entries
free. The older entries are retired six cycles later. The case checks that
no uop-cache request is offered before the cycle in which the target's
entry is allocated, and that the request names that entry and the
target's window. On seeds 1, 2 and 3 the target is allocated 8 cycles
after the restart and requested in the 9th. In the third, a
trap-and-redirect to parcel 0 runs both paths and the merge fails the
target. The case checks that the miss event comes once for the target and
once for each of the two ordinary requests that follow, and that three
requests made after the uop cache is disabled give none.

A last directed case sends five trap-and-redirects with the uop cache on,
which set and clear single-step in turn, starting from reset with it
clear. In the cycle after each transfer a restart that sets single-step
must run the legacy path alone and offer no uop-cache request for six
cycles, and one that clears it must run both paths and request the target.
A fusion-suppress refetch with single-step off then runs the legacy path
alone, and its request and the two after it must give three miss events.

With ``+restart_cases`` the testbench runs only the first two of the cases
with the uop cache on, which are written for any size. ``make formal-sim`` runs them at
the reduced sizes of the proofs, where the queue stops at two live
entries, with the same result.

10 Delivery path
================

10.1 Paths
----------

Each entry is delivered either by the legacy path or by the uop cache.
``flu_ftq_path`` keeps one path at a time in ``mode`` and switches only at
entry boundaries. The modes are listed in the following table.

========  =====================================================================================
mode      delivery
========  =====================================================================================
legacy    The fetch request registers send entries in order. Uop-cache requests are off.
uop       Entries go to the uop cache, up to three per cycle from ``uc_next``, while each is
cache     allocated, final and marked as a hit. Legacy fetch is held, and its pointer follows
          ``uc_next`` so that it never falls behind the head.
both      Set by a back-end restart to a canonical target. The restart request is sent to the
          legacy path as before and, in the same cycle 1, to the uop cache with end parcel 15
          and ``end_final`` 0. Nothing else is requested until the trim stage passes or fails
          the target, except that legacy fetch also sends the carried-in window of a target
          in parcel 15. A non-canonical restart stays on the legacy path.
========  =====================================================================================

A back-end restart runs both paths only while the uop cache is enabled,
single-step is off and the restart is no fusion-suppress refetch. A
trap-and-redirect is judged by its own ``single_step``, taken from the
redirect port in its transfer cycle, because ``context_o`` changes only at
the end of that cycle. A resolution keeps the context, so it is judged by
``context_o``. Every later use of single-step in the path choice reads
``context_o``, which holds the restart's context from cycle 1 on.

The uop-cache requests of a restart target go out in cycle 1 only when at
least three entries are free in cycle 0, counted from the head before the
restart, so that the predictor allocates the target's entry in cycle 1.
Otherwise they wait until the predictor has allocated that entry and go out
in the cycle after the allocation. The output
stage rebuilds the PC of every uop from its entry, and the trim stage holds
only the uops of the entry it checks, so a target in parcel 15 would
otherwise reach rename with the window of the slot's previous entry. The
predictor allocates in a restart cycle whenever allocation is ready.

The signals that fan out into the uop cache, the trim stage and the merge
start at registers of the path choice, which are loaded from the
next-state values. The registers are listed in the following table.

====================  ====================================================================
register              contents
====================  ====================================================================
``uc_ptr_q``          ``uc_next`` plus 0 to 3. The request ports read their entries at
                      these pointers, and the take selects the next copies among values
                      formed ahead of it, each already compared with a predictor cut.
``stream_open_q``     uop-cache mode with no switch out and no uop-cache flush pending
``uc_source_q``       a mode other than legacy, the merge's source select
``head_target_q``,    both requests of a restart target, formed from the restart PC in
``head_carried_q``    the restart cycle
``head_now_q``        the ``now`` marks and valid bits of those two requests, set in cycle 1
                      when the restart found room and otherwise from the cycle after the
                      target's allocation
``head_live_q``       the target's entry has been allocated since the restart
``trim_ftq_q``        the entry that the trim stage checks (the target, or the window
                      after it for a target in parcel 15)
``pair_taken_q``      a target in parcel 15 that the predictor ended taken at its
                      allocation, so the trim stage fails the carried-in window
``uc_drop_o``,        both paths ended without an outcome of the trim stage, so the trim
``uc_drop_all_o``     stage drops the uop-cache uops of its entry or all of them
====================  ====================================================================

10.2 Marks
----------

Every entry is looked up in the cycle it is allocated, on the lookup port
of its window, with the entry parcel of its PC. The response, two cycles
later at the earliest (doc/uop_cache.rst, section 3.3), sets the entry's
mark (valid and hit), and the uop cache keeps the lookup's record for the
entry. Allocation clears the mark of its slot and wins over a response for
the same slot. A hit mark whose record the uop
cache has failed (``record_live_o`` low, doc/uop_cache.rst section 3.2)
loses its valid bit, so the entry is looked up again. When the next entry
of the active path has no valid mark, lookup port 2 looks it up again in a
cycle in which the predictor does not use it, because a back-end flush
drops the responses in flight. On the legacy path the entry after the fetch
pointer is looked up again in the same way while its mark is a miss,
because the predictor runs ahead of the fills of a short loop and the marks
of its windows are then stale. An entry is eligible for the uop cache when
its mark is a hit, its record is live, the uop cache is enabled,
single-step is off and the entry is not the target of a fusion-suppress
refetch. A response for an entry with the hole flag of section 4.2 is taken
as a miss, because its 48-bit window can hit on canonical code. A request
for an eligible entry reads its record in the uop cache, and the restart
target and its carried-in next window are requested with ``now`` set while
they are offered, because no record exists for them yet, and are looked up
in the same cycle on the lookup ports of the same index. An entry allocated
in that cycle on one of those ports is looked up again later.

10.3 Switches
-------------

The switches and their conditions are given in the following table.

==================  =====================================================================================
switch              rule
==================  =====================================================================================
legacy to uop       When the legacy fetch pointer reaches an eligible, final entry X whose
cache               predecessor is final and was fetched on the legacy path, fetch holds at X. The
                    switch completes when the newest legacy uop at the merge is the last uop of X - 1
                    (``last`` set, ending on X - 1's end parcel), and the legacy path is then
                    flushed, which drops an open first half of X - 1 left in the aligner. When the
                    aligner reports a carry-out for X - 1, the switch is refused for X and the legacy
                    path fetches X. An X marked ``carried`` is a switch point only after an X - 1
                    that runs untaken to parcel 15, and is then handled as in section 10.4. It is no
                    switch point when it follows the legacy base set by a loop-buffer exit, because
                    the resumed legacy path fetches its window for the carried half anyway. No X is a
                    switch point when X - 1 starts in parcel 15 or a split resumed the legacy path
                    at parcel 15 of X - 1, because the legacy part of X - 1 can then be an open
                    first half alone, which gives neither a last uop nor, while X is held, a
                    carry-out report. A predictor override holds the switch back only when it cuts X
                    or rewrites X's prediction, that is when its new tail is at or before X + 1.
                    A fault uop never completes the switch, because no uop may follow it before the
                    back end redirects, so a switch pending behind a fault uop waits for that
                    restart.
uop cache to        When the next entry is final and marked as a miss, requests stop. Once every
legacy              requested entry has passed the merge check, the legacy path is flushed, the
                    sequencer is loaded with the tracked vtype, and fetch resumes at that entry.
                    While the uop cache is disabled, a final next entry without a mark is taken as
                    a miss, because its relookup is held off and no mark would come.
failed check        A failed record at the merge switches at once. The uop cache is flushed from the
                    failed entry, the legacy path is flushed and restored, and fetch resumes at the
                    failed entry.
restart target      A pass of the trim stage continues on the uop cache from the next entry and
                    flushes the legacy path. A failure leaves the legacy fetch of the target running
                    and continues on the legacy path. A split flushes the legacy path and resumes it
                    inside the target entry, at the parcel after its cached end. When a target in
                    parcel 15 passed with its uop and the carried-in window failed its check, the
                    legacy path is flushed and resumes at that window. When the target entry holds
                    only the open first half of its instruction, which the merge reports with the
                    failure (``fail_carried_o``), the legacy path is not flushed. It goes on with the
                    target and the carried-in window that it has already fetched, so that the
                    restart meets the latency of an I-cache hit. When the legacy path goes on after
                    the carried-in window was sent, fetch holds for one cycle, because the mark of
                    the entry after that window arrives a cycle later and a switch into the uop
                    cache at that entry needs it. A predictor override of a target in parcel 15
                    that cuts the carried-in window ends both paths in the next cycle. The legacy
                    path then goes on with the target, or, when the target passed with a whole
                    instruction and no carry-out, is flushed and resumes at the new window. A
                    target in parcel 15 that the predictor ended taken at its allocation is
                    followed by the branch target, so the trim stage fails the carried-in window
                    (``pair_taken_q``) and the legacy path goes on with the target.
==================  =====================================================================================

A decode redirect leaves older uops in the legacy path, so it restarts on
the legacy path alone. When it ends both paths, the target's legacy uops
wait at the merge, and the uop-cache uops behind the merge are dropped at
the trim stage in the next cycle (``uc_drop_all_o``, doc/uop_cache.rst,
section 9.2). The legacy flush is a full fetch-side flush and a
flush of decode, fusion and the sequencer. It does not reach the
predictor, the FTQ entries, the tracker or the queue, and decode output in
its cycle is ignored like that of a full fetch flush. The merge takes no
legacy group in that cycle either. The ``path_switch``
event counts every completed switch.

``uop_cache_miss`` counts every entry that the legacy path delivers once,
while the uop cache is enabled and ``context_o`` has single-step off. The
rules are given in the following table.

====================  ====================================================================
legacy request        count
====================  ====================================================================
outside both paths    One in the cycle after it transfers, restart requests included. A
                      request for an entry that is later cut or flushed still counts.
carried resume        None. It reads again the last parcel of an entry that the uop cache
                      delivered, and the next entry counts at its own request.
while both paths run  The requests of the target and of its carried-in window wait for
                      the outcome. They count in the cycle after both paths end with the
                      legacy path going on with their entries, that is after a failed
                      target, a failed carried-in window behind a target that holds only an
                      open first half, a predictor cut of the carried-in window that
                      leaves the target to the legacy path, or a decode redirect. A
                      request whose entry the cut or the decode redirect drops does not
                      count. When both paths end with a legacy flush (a pass, a split, a
                      resume at the carried-in window or at the window after a cut, a
                      back-end restart, a loop-buffer lock or exit), none of them counts,
                      and the resumed requests count instead.
====================  ====================================================================

The event register carries one count a cycle. When two counts fall due
together, the second is kept in ``miss_owed_q`` and given in the next cycle
that has no count of its own. Two counts fall due together only at the end
of both paths, for a target in parcel 15 and its carried-in window, and no
earlier than cycle 2 after the restart. Nothing falls due in the cycles in
which both paths run before that end, so no more than one count waits
(MissOwedOnce_A).

10.4 Carry across paths
-----------------------

Entries that start with a carried half are cached with start -1. Each
entry's mark also keeps the ``carried`` flag of its lookup, and an entry
with that flag is requested with start -1.

The aligner reports the carry-out of an entry only with the window of the
next entry, which fetch holds back during a switch into the uop cache. The
carry state at the switch point X is therefore taken from the mark of X. An
X marked ``carried`` after an X - 1 that ends untaken in parcel 15 expects
X - 1 to end with an open first half. The switch then completes when the
newest legacy uop is the last uop of X - 1 ending in parcel 14, and the
path choice sets the merge's carry state (``carry_in_o``) in the next
cycle, so that X passes its start check. It is refused when X - 1 delivers
a uop ending in parcel 15. Such an X is no switch point when the lookup of
X - 1 missed, because the fill of X - 1 ends only with the aligner's
carry-out report, which comes with the window of X. Legacy fetch then reads
X, and the next pass over the code finds X - 1 in the uop cache. Every
other X expects no carry-out, and its switch is refused when the aligner
reports one for X - 1. An X cached with
start 0 after an X - 1 that runs untaken to parcel 15 is also refused when
X - 1 delivers a uop ending in parcel 14, because the aligner would report
the carry-out only with the window of X, which fetch holds. Such a record
is left by code whose instructions overlap: a jump to parcel 0 of X fills
X with start 0, while the sequential path runs a 32-bit instruction from
parcel 15 of X - 1 into X. The legacy path then fetches X and the aligner
forms the straddling instruction. The refusal can also follow a 16-bit
instruction in parcel 15 that reaches the merge in a later group than the
uop ending in parcel 14, which costs the switch and nothing else. The open half
stays in the aligner until the legacy flush at the switch's completion. When the legacy
path takes over after an entry that the uop cache delivered with a
carry-out (the merge's carry state at the resume), fetch starts one entry
earlier, at parcel 15 of that entry, with ``carried`` set in the request,
so that the aligner forms the straddling instruction for the first legacy
entry. A restart to parcel 15 requests the target and the carried-in next
window (start -1, end 15, ``end_final`` 0) in cycle 1, and the trim stage
then cuts the second entry.

10.5 Tests
----------

``make unit-ftq_path`` (``dv/unit/ftq_path``) drives ``flu_ftq_path`` for
48,000 cycles from a queue model with random allocation, entries final two cycles later, 80 %
of them cached and an eighth of the cached ones marked ``carried``, random
request takes, passes two to four cycles after a take, failed checks,
restarts (half of them to parcel 15, a quarter of the targets allocated
taken) with a trim pass, split or failure or
a failed carried-in window, room for an allocation taken from the model's
pointers, predictor overrides that rewrite the oldest
entry that is not final and cut the entries after it, and legacy last-uop
and carry-out reports. It checks that from every restart each
entry is delivered exactly once and in order by one path, that a failed
entry is delivered again by the legacy path, that a restart target is
requested once, that legacy fetch and uop-cache requests never run in one
cycle outside a restart, that legacy fetch sends only the carried-in window
of a restart to parcel 15 while both paths run, that no legacy flush meets legacy entries in flight, that a switch
is refused only after a carry-out of the entry before it, that an entry
marked ``carried`` is requested with start -1, that a restart to parcel 15
requests its carried-in window with start -1, that no switch starts at
an entry marked ``carried`` after an entry whose lookup missed, that a
split resumes the
legacy path at the split entry and parcel, that the carry is handed to the
merge only after an entry with a carry-out, that a completed switch into
the uop cache flushes the legacy path in the next cycle, that a pending
switch ends only by its completion, a refusal, a restart or a cut of its
entry, that ``pair_taken_o`` follows the allocated end of a restart target
in parcel 15 from the cycle after the allocation, and that delivery never stops
for 400 cycles. After the random run a directed case restarts to parcel 0
of an entry that ends with an open first half in parcel 15, splits it at
parcel 15 in the trim stage and caches the next entry with a carried-in
start. The legacy model reports no uop and no carry-out for an entry split
at parcel 15 with an open first half, as the legacy path delivers none, and
the case fails unless the next entry is delivered within 300 cycles. A
second directed case restarts to parcel 15 of an entry cached with an open
first half alone, ahead of a window that misses. Both head requests are
taken at once, the target passes and the carried-in window fails in the
same cycle two cycles later, and the legacy model reports each fetched
entry 4 cycles after its request. The case fails unless the first legacy
report comes within 8 cycles of the restart. The
test ends with a loop-buffer exit and checks that the legacy
path is restored with the loop's vtype in the next cycle. Half of the entries that end in parcel 15 end with an open
first half, whose legacy delivery ends in parcel 14. Three quarters of the
entries after them are marked ``carried``, and the others are cached with
start 0, as overlapping code leaves them. A switch may also be refused at
such a start-0 entry. The run fails unless it reaches 1,000
uop-cache deliveries, 50 switches, 10 failed entries, 10 trims, 5 restart
pairs, 3 splits, 50 requests with start -1, 5 switches that hand a carry
over, 5 refusals at a start-0 entry, 5 overrides while a switch is pending
and 5 cycles in which fetch waits at an entry marked ``carried`` after a
missed entry (held). The results are given in the following table.

=====  =========  =======  ========  ======  =====  =====  ======  =======  ========  ========  =========  ====  ======
seed   uop cache  legacy   switches  failed  trims  pairs  splits  carried  carry     start-0   overrides  held  result
                                                                            handed    refusals  beside a
                                                                            over                switch
=====  =========  =======  ========  ======  =====  =====  ======  =======  ========  ========  =========  ====  ======
1      13,797     3,750    5,578     482     123    68     21      278      14        21        91         51    pass
2      13,537     3,830    5,629     496     114    51     20      258      19        23        102        52    pass
3      13,619     3,829    5,602     494     120    64     23      292      14        17        133        50    pass
=====  =========  =======  ========  ======  =====  =====  ======  =======  ========  ========  =========  ====  ======

Before the refusal at a start-0 entry was added, seed 1 of this test stopped
at its 400-cycle delivery check, with fetch held at such an entry. The
directed restart to parcel 15 gives its first legacy report 5 cycles after
the restart on every seed, and 9 cycles when the path choice flushes the
legacy path and resumes it at the carried-in window.

After the random run and a reset, a directed case runs with every window
cached and no restarts, overrides, failures or carry-outs. Once the path is
on the uop cache, the record of the entry after the next one is failed so
that its mark drops, the next entry is taken alone, and the uop cache is
disabled as the unmarked entry becomes next. The legacy path must resume at
that entry within 20 cycles, and every entry must then be delivered in order
within 400 cycles. The case passes on seeds 1, 2 and 3, and it stops at the
20-cycle bound on all three when a disabled uop cache does not turn an
unmarked next entry into a miss.

Eight directed cases follow, each from reset, in which the testbench drives
the queue, legacy fetch and the uop cache by hand. Legacy fetch sends the
restart request in the cycle after the restart and then one request a
cycle while the path choice allows it, and a carried resume first reads
the entry before the resume again. The context input takes the
single-step of each restart at the end of its cycle, as ``context_o``
does. In the first case, four back-end restarts set and clear single-step
in turn, the first from a context with it clear. A restart that sets it
must run the legacy path alone with no uop-cache request for six cycles,
and one that clears it must run both paths and request the target in the
next cycle. The other seven count ``uop_cache_miss_o`` over the case and
compare the total with the entries that the legacy path delivers, as the
following table gives. The first four restart to parcel 15 with both
paths running, and the restart request and the carried-in window's
request are sent before the outcome.

==============================  ===========================================================  =======
case                            stimulus                                                     entries
==============================  ===========================================================  =======
window failed                   the carried-in window fails its check                        1
target failed                   the trim stage fails the target                              2
pair cut                        a predictor cut of the carried-in window, then one new       2
                                window
decode redirect in the window   a decode redirect of the carried-in window, whose request    3
                                follows at once, so that a count waits
fusion-suppress refetch         a refetch to parcel 0 of three windows                       3
decode redirect                 a decode restart on the legacy path with three windows       3
carried resume                  the uop cache delivers the target and the entry after it,    1
                                which ends with an open first half, and the next entry
                                misses
==============================  ===========================================================  =======

All eight pass on seeds 1, 2 and 3 (``make unit-ftq_path``).

The path choice is also run by
every top-level test with the uop cache on (``make top-tests``), among them
hot_loop, mispredict_latency_uop_cache and the invalidation, fence.i and
sfence.vma tests. Two of them aim at the switch point. uc_overlap_switch
(program ucoverlap) enters a window at parcel 0 on odd passes and through
a 32-bit instruction from parcel 15 of the window before it on even passes,
so that the uop cache holds the window with start 0 and with start -1, and
every instruction is checked against the reference simulator's log.
It took the window from the uop cache 190 times of 400 (``make top-tests``
and the Verilator build of ``make coverage``). Without the refusal at a
start-0 entry it stopped at the cycle watchdog after 265 of 4,416
instructions. uc_jump_lost_l0_off (program ucjump) runs
with the L0 BTB off, where the main BTB overrides a younger entry in most
cycles, and needs 20 of the 80 warm calls of its jump window from the uop
cache. It took 28 of them from the uop cache in both builds, and had none
while every override held the switch back. The assertions of the module check contiguous requests,
no request on the legacy path, no legacy fetch off it, passes in order, a
switch to the legacy path only after every request passed and no more than
one waiting miss count.

10.6 Limitations
----------------

* Only the first entry start of a uop-cache group writes its entry's vtype
  and stack delta, because the store takes one checkpoint per cycle. The
  path choice restores the sequencer from the tracked vtype and does not
  read the stored values.
* An entry switched to the uop cache gives decode no branch slots, so its
  not-taken branches are not trained from decode.
* The carry state at a switch point comes from the mark of the entry and
  not from the aligner. An X marked ``carried`` was filled after a 32-bit
  instruction that starts in parcel 15 of X - 1. The length of an
  instruction is set by its first parcel, so every path that reaches parcel
  15 of X - 1 as an instruction start decodes the same 32-bit instruction
  there, and a path on which parcel 15 is the second half of an instruction
  from parcel 14 ends X - 1 in parcel 15 and is refused. A 16-bit
  instruction in parcel 15 ahead of an X marked ``carried`` therefore needs
  a change of the code in X - 1, which fails the records of X through its
  carried reference (doc/uop_cache.rst section 3.2).

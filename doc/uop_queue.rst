.. ============================================================================
.. uop_queue.rst
.. Uop queue and loop buffer datasheet
.. ============================================================================

===========================
Uop queue and loop buffer
===========================

1 Design
========

``flu_uop_queue`` holds 128 uops between the stack-pointer tracker and
rename. Its storage is eight banks of 16 rows in flops. Up to eight uops are
written per cycle, input slot k at position write pointer + k, so the uops
of one cycle always land in eight different banks. An output register
presents up to six uops to rename. The PC, predicted target and entry end of
every uop are rebuilt behind it from an FTQ read of the held group, so no
FTQ read lies on the load of the output register. Decode can still cut the
entry of a held uop, so the fields read in the first cycle of a group are
kept and shown until the group transfers, and rename sees it unchanged. An empty queue bypasses
the storage, so a uop written in cycle n is valid at rename in cycle n + 1.

The loop buffer lives inside the queue and replays a loop body from the
queue storage itself. It watches the uops that transfer to rename, and when
two consecutive iterations of a loop were identical it locks the body, stops
the delivery paths and reads the body again and again, six uops per cycle.
The predictor keeps running, and every replayed uop takes the FTQ pointer of
the new entry that predicts it, so resolution, retire and training see the
same entries as for a path delivery. The replay ends at the first new entry
whose prediction differs from the body, and the paths restart there.

The unit is made of the modules listed in the following table. The types
shared with the FTQ are in ``flu_uop_queue_pkg``.

========================  ===================================================
module                    content
========================  ===================================================
``flu_uop_queue``         storage, pointers, output register, events
``flu_uop_queue_loop``    detection, loop state, lock pulse and drain before
                          the exit
``flu_uop_queue_table``   locked entries in eight banks, their compare and
                          reads
``flu_uop_queue_xfer``    transfer stage, arming and closing branches
``flu_uop_queue_replay``  replay cursor, group select, entry take
``flu_uop_queue_stream``  stream compare and exit record
========================  ===================================================

2 Ports
=======

The ports of ``flu_uop_queue`` are listed in the following table. The
loop-buffer ports connect to the FTQ's loop module (section 7).

========================  ===  ========================  =============================================
port                      dir  type                      use
========================  ===  ========================  =============================================
``uq_valid_i``            in   logic [8]                 uops from the tracker, contiguous from slot 0
``uq_i``                  in   ``uq_uop_t`` [8]          uop, FTQ pointer, vtype state, stack delta,
                                                         ROM flag
``uq_ready_o``            out  logic                     at most 120 uops held (56 while a loop is
                                                         detected, so that a 64-uop body is still
                                                         stored at the lock), low in reset and in the
                                                         first cycle after it
``flush_all_i``           in   logic                     back-end redirect, empties the queue and
                                                         drops the loop buffer
``decode_redirect_i``     in   logic                     FTQ ``decode_redirect_o``, restarts detection
``path_idle_i``           in   logic                     no uop in decode, fusion, sequencer and tracker
``context_i``             in   ``context_t``             translation mode of the PC rebuild,
                                                         ``single_step`` stops detection
``cfg_i``                 in   ``cfg_t``                 ``loop_buffer_off``, ``fusion_off``,
                                                         ``fuse_pair_off``
``rename_valid_o``        out  logic [6]                 contiguous from slot 0
``rename_uop_o``          out  ``rename_uop_t`` [6]      rename form
``rename_ready_i``        in   logic                     the whole group transfers
``out_info_ptr_o``        out  ``ftq_ptr_t`` [6]         FTQ read for the PC rebuild, from the output
                                                         register
``out_info_i``            in   ``ftq_info_t`` [6]        same cycle
``lb_lock_valid_o``       out  logic                     pulse, the body is locked
``lb_lock_ftq_o``         out  ``ftq_ptr_t``             first entry the loop buffer replays
``lb_lock_vstate_o``      out  ``vstate_t``              vtype state after the closing branch, with
                                                         the lock pulse
``lb_lock_sp_delta_o``    out  ``sp_delta_t``            stack delta after the closing branch, with
                                                         the lock pulse
``lb_entry_valid_i``      in   logic [3]                 new FTQ entries, contiguous from bit 0
``lb_entry_i``            in   ``lb_entry_t`` [3]        pointer, window, start, end parcel, taken,
                                                         target, final flag
``lb_entry_take_o``       out  logic [2]                 entries taken this cycle, 0 to 3
``lb_exit_valid_o``       out  logic                     pulse, the replay has ended
``lb_exit_o``             out  ``lb_exit_t``             exit record
``lb_active_o``           out  logic                     from the cycle after the lock to the exit
``uops_decoder_o``        out  logic [4]                 events, registered, section 6
``uops_rom_o``            out  logic [4]
``uops_uop_cache_o``      out  logic [4]
``uops_loop_o``           out  logic [4]
``rename_empty_slots_o``  out  logic [3]
========================  ===  ========================  =============================================

3 Detection
===========

3.1 Rules
---------

A backward taken branch is a uop that ends a predicted-taken entry and
whose predicted target is not above its own PC. Its target is the loop
head. The loop buffer locks the body from the head to that branch when the
following all hold for the iteration that has just been compared:

* the previous iteration had the same entries, compared field by field
  (window, start, end parcel, taken, target), the same uop count, the same
  carry-out, exit vtype state and exit stack delta for every entry
* the body has at most 64 uops, in any number of entries
* every entry without uops holds only the first half of an instruction
  that straddles into the next entry, whose first uop has offset -1
* no three consecutive entries of the body end with the first half of a
  straddling instruction, an entry without uops counted as one, because
  the replay loads such a chain only together with the entry that ends it
  and compares three entries at a time (section 5)
* the vtype state and stack delta after the closing branch equal those
  after the closing branch of the iteration before, so the net stack delta
  is zero and the vtype is equal at both ends
* no uop is a ROM uop, a vsetvl, a stack-pointer sync uop, a fault uop or
  a fused pair whose fusion is off, none has an unknown vtype, and every
  entry was final when its uops were transferred
* the loop-buffer disable bit and single-step are off
* the body is still in the storage, that is, the uops held behind it plus
  its own uops are at most 128 (the writes of the lock cycle are left out,
  because a write is taken during detection only with at most 56 uops held)

3.2 Sequence
------------

Detection runs on the uops that transfer to rename. A transfer stage
reduces them to a few flags per slot (taken end, backward branch, branch to
the head, forbidden uop, FTQ pointer change) and the fields of their
entries, and detection works on these in the next cycle. It goes through
the states of the following table and returns to idle on any failed rule, a
back-end flush, a decode redirect, the disable bit, a fusion stop (section 5)
or single-step.

=======  ======================================================================
state    action
=======  ======================================================================
idle     a backward taken branch from the paths that ends its rename group
         arms detection and gives the head, unless that head is refused
record   writes one locked entry per entry with uops of the iteration
compare  compares every entry with the recorded one, and marks the storage
         position of the head and the body offset of every entry end
=======  ======================================================================

An entry without uops is recorded with the entry that follows it, so the
body holds at most 64 entries with uops and 64 without, and a 64-uop body
spans at most 128 FTQ entries (64 entries of one uop, each after an entry
without uops). The fields of an entry without uops are implied by the next
entry: the window before the next entry's, start and end at the last
parcel, not taken, and the next entry's window as target.

The entries of an iteration must be consecutive FTQ entries. A uop whose
FTQ pointer skips exactly one entry and whose offset is -1 follows an entry
without uops, and any other skip fails the iteration.

A branch to the head counts only when it is a backward taken end. While the
loop buffer is enabled and no loop replays, a rename group ends at its first
control transfer, that is, at the last uop of an instruction whose
control-transfer type is not none. Every taken end is such a uop, because
decode redirects an entry predicted taken at any other instruction before
its uops reach the queue, so every iteration ends on a group boundary. The
cut is judged from the uop alone and not from the FTQ, so that no FTQ read
lies between the write port's bypass and the queue pointers. A group
therefore also ends at a transfer that is not taken, and every cut leaves
the rest of its group empty. The first iteration ends with the arming
branch, the second is recorded and the third compared, so the lock
point is the start of the fourth iteration when detection is idle and holds
no refused head as the loop is entered, and never earlier. In record and
compare, the queue loads nothing while a taken end is in the output register
or in the transfer stage, so the group with the closing branch leaves the output register
empty for two cycles. The lock is taken in the cycle after that group
transfers to rename. The uops written behind the body are then dropped,
because they belong to the entries the loop buffer will replay, and the
queue accepts and drops every further write until the exit record is sent.

Some refusals would repeat in every pass, while the cut kept ending groups
at each control transfer and arming again put every pass through record.
Detection therefore keeps the head of a loop refused for one of the
following reasons:

* the recorded iteration passes 64 uops
* it holds a chain of three entries with a carry-out (section 3.1)
* the vtype state or stack delta after its closing branch differs from
  that after the arming branch, whose vtype is known (a net stack delta, or
  a vtype that changes between iterations)
* the recorded or the compared iteration holds a ROM uop, a fault uop or
  a vsetvl

An iteration that has shown a backward taken branch to another target holds
an inner loop and is never refused, so that the inner loop's next branch
arms detection at once.

As long as detection holds a refused head, groups are not cut and no branch
to that head arms detection. The head is dropped at a backward taken branch
to another target, which arms nothing itself, because its group was not cut,
and on a back-end flush, a decode redirect, the disable bit, a fusion stop
or single-step. A loop entered while a head is held therefore locks at the
start of its fifth iteration at the earliest. No count of uops drops the
head, because a body of more than 64 uops shows no branch to its head
within 64 uops.

The other failed rules can pass in a later iteration of the same loop, and
the loop then locks, so they return detection to idle without keeping the
head: a sync uop, an unknown vtype, a fused pair whose fusion is off, an
entry that is not final, an FTQ pointer that skips an entry, a compared
iteration that differs from the recorded one and a body that no longer fits
in the storage. A loop that fails one of them in every pass is armed again
in every pass, and its groups keep ending at control transfers. A branch
replayed by the loop buffer arms nothing, because the entries after the
replay are those that the locked body does not predict.

4 Replay
========

Replay reads the body from the storage. A cursor gives the body offset of
the next uop and the locked entry it belongs to. Each bank has one read
port, port A, which reads from the cursor's position as the queue head
would. The slots past the loop's wrap read a copy of the first eight body
uops, one per bank, so a group that wraps around the body end costs no
bubble. The copy is taken from port A in the cycle of the lock pulse, when
its rows point at the body head and the replay loads nothing, and the
storage is not written while the loop replays. Bodies shorter than six uops
wrap more than once in a group and read every wrapped slot from the copy.

The locked entries are kept in eight banks of eight rows, entry e in row
e / 8 of bank e mod 8, so the up to seven entries that one transfer group
records or compares, and the four that the stream reads ahead, lie in
different banks. Each bank writes at most one entry per cycle and reads one
row, whose base is the iteration's entry count in compare and the last
stream entry in replay. Compare checks each bank's row against the entry
that the group offers that bank. A stream that wraps past the body end
reads the first three entries directly. One further read port serves the
closing entry at the lock and the last replayed entry of the exit record.

The rows that port A reads in each bank are held in one register set. The
rows of the next cycle are formed ahead for every count of uops that a
group can load, from the queue's read pointer and from the cursor, and the
next state of the loop buffer picks between the two, so port A's address
comes straight from flops. The rename cut of section 3.2 is taken from the
uops of the paths alone, because no path uop is loaded during a replay.

Every per-slot value of a replay group is also registered in the cycle
before: the body offset, the entry end and the entry without uops at that
offset, the stream entry of the slot and its FTQ pointer. The locked
entries of the next three stream entries, with the fields they must show,
are registered too. The stream compare therefore starts at flops, and its
result picks the next group's values by one-hot selects of the loaded uop
count and the taken entry count. The taken entry count is formed from the
compare and the registered stream entries of the slots, without waiting
for the loaded count. A replayed uop enters the output register
with the registered FTQ pointer of its slot, from which the PC rebuild reads
the FTQ in the next cycle. In the cycle of
the lock pulse the replay loads nothing and forms its first group from the
finished body, and the stream is compared from the next cycle.

The uops of a group belong to the rest of the entry that the cursor is in
and to up to three consecutive stream entries. The k-th stream entry is
compared with the k-th new FTQ entry of the stream (section 7), and its
slots are loaded only when that FTQ entry is valid, final and equal to the
locked entry. A replayed uop takes the pointer of its matched FTQ entry, and
its vtype state and stack delta are the stored ones. The FTQ entry is taken
in the cycle in which the first uop of its entry is loaded into the output
register, and the cursor moves past it with the last one. The stream
therefore starts after the entry that the cursor is in, which is not
compared again. When a new entry is not yet valid or not yet final, the
group stops before it and continues later. An entry without uops is
compared with its implied fields and taken in the cycle in which the first
uop of the next entry is loaded.

A group starts at most three entries, entries without uops included, so a
body of entries of one or two uops replays at less than six
uops per cycle. The replay also takes no entry before the FTQ has allocated
it, and the predictor allocates at most one entry that ends in a taken
branch per cycle (one more cycle on a main BTB hit). A body of more than 16
entries holds taken branches inside it, so it replays at most its uops per
taken entry in each cycle, and six only when that ratio is six or more.

An entry with a carry-out is loaded only when the rest of its chain and the
entry that ends the chain are among the three compared entries (section 5).
A group that meets a chain of two such entries in its second stream entry
therefore stops before the chain, which is loaded in the next cycle. A
group that starts inside the closing entry compares the three entries after
it, so a body of three entries whose first one or two carry out still
replays six uops per cycle at the loop wrap (section 10).

5 Exit and drop
===============

The replay exits at an entry boundary and sends an exit record, or is
dropped without one, in the cases of the following table.

==============================================  ================================================
event                                           action
==============================================  ================================================
a final new entry differs from the locked       exit before that entry
entry it is compared with
disable bit set                                 exit at the next entry boundary, the current
                                                entry is finished first
fusion turned off for any pair                  fusion stop, as for the disable bit
back-end redirect (mispredict, trap, xret,      drop, with the queue
fence.i, sfence.vma, refetch), which also
carries any ASID, privilege or single-step
change
reset                                           drop
==============================================  ================================================

A configuration write that turns fusion off for a pair, through
``fusion_off`` or ``fuse_pair_off``, starts a fusion stop in the cycle
after the new value reaches ``cfg_i``. The stop acts as the disable bit
does and lasts until detection is idle again. Because detection also
refuses a fused pair whose fusion is off, no FTQ entry allocated after the
write receives a fused uop of that pair from the loop buffer
(doc/interface.rst, section 5). An entry allocated in the cycle of the new
value reaches the stream one cycle later, so the registered stop still
comes before it.

The paths cannot restart inside a straddling instruction, so the replay never
ends after an entry with a carry-out. Such an entry is loaded only when the
entry after it can be loaded too, and a differing entry after a chain of
such entries ends the replay before the chain. The exit record holds the
first entry not replayed and the carry-out, exit vtype state and exit stack
delta of the last replayed entry, and its carry-out is therefore always 0. When the first
new entry already differs, the last replayed entry is the closing entry of
the compared iteration. The record is sent once the paths have drained,
that is, once ``path_idle_i`` has been high in a cycle at least three cycles
after the lock pulse, so that no dropped item can reach the queue after the
paths restart.

6 Events
========

Every event line counts at the rename transfer and is registered, so it
shows the count of a transfer in the next cycle. A replayed uop is counted
in ``uops_loop_o`` only, a ROM uop from the paths in ``uops_rom_o`` and any
other uop in ``uops_decoder_o``.

7 FTQ contract
==============

The FTQ side of the loop buffer is ``flu_ftq_loop``, inside ``flu_ftq``. It
presents the stream from three extra read ports of the entry store, stops
and restarts the delivery paths through the path choice (``flu_ftq_path``)
and the fetch request register, and keeps the rules of the following table.
Cycle 0 is the cycle of the pulse named in each row.

=================================  ============================================================
event                              FTQ side
=================================  ============================================================
``lb_lock_valid_o``                From cycle 0 no fetch step, uop-cache request, switch to the
                                   uop cache, decode redirect or decode transfer report is
                                   taken, and a fetch request held for the lock entry or a
                                   later one is withdrawn, unless it is a restart request,
                                   which is taken by cycle 1. In cycle 2 the legacy path is
                                   flushed whole and the uop cache from the lock entry, and the
                                   path choice is set to the legacy path. With that flush the
                                   sequencer takes ``lb_lock_vstate_o`` as at a path switch
                                   that resumes the lock entry, and the tracker and the merge
                                   take ``lb_lock_vstate_o`` and ``lb_lock_sp_delta_o`` as at a
                                   back-end restore, so that no dropped uop leaves state behind.
                                   A request that leaves the fetch request register in the
                                   cycle of the flush would still reach the paths, so when the
                                   register was not empty in cycle 0, the paths are flushed and
                                   restored once more, two cycles after the register is empty.
                                   After the last of these flushes the fetch pointer follows the
                                   stream base, so that replayed entries count as delivered for
                                   retirement.
every cycle while active           The stream shows the allocated entries from its base with
                                   ``final_end`` as for ``out_info``, from registers and the
                                   entry store. The base moves by ``lb_entry_take_o``.
``path_idle_i``                    The top drives it high only when the last flush above has
                                   been applied and no uop is left in decode, fusion, the
                                   sequencer, the merge, the tracker, the trim stage or the
                                   uop-cache beat.
``lb_exit_valid_o``                In cycle 1 fetch is still held. The path choice restarts the
                                   legacy path at the record's entry with a legacy flush and a
                                   resume of the fetch pointer, and the sequencer takes the
                                   record's vtype state. The tracker takes the record's stack
                                   delta and vtype state, and the merge its vtype state, as for
                                   a back-end restore.
back-end restart or reset          The loop state is cleared, and no exit follows.
=================================  ============================================================

8 Assertions
============

The unit checks the rules of the following table with concurrent
assertions, besides the queue's own.

==============================  ==============================================================
assertion                       rule
==============================  ==============================================================
StreamInOrder_A                 stream entry k carries the base pointer + k
StreamContiguous_A              stream valid bits are contiguous from bit 0
TakeFinal_A                     only valid, final entries are taken
ReplayContiguous_A              replay slots are contiguous from slot 0
ReplayWithinStream_A            the slots of a group span at most 13 stream entries
LoadedOneHot_A                  the loaded slot count is one-hot
TakeInStream_A                  the taken entry count is one-hot and at most three
GroupBitsMatch_A                the registered entry end and entry without uops of a
                                slot are those of its body offset
GroupEntryMatches_A             the registered stream entry of a slot counts the ends and
                                entries without uops before it
ReplayFtqMatches_A              the registered FTQ pointer of a slot is that of the
                                cursor's entry plus the slot's entry count
StreamExpectMatches_A           the registered expected fields of the last stream
                                entry are those of its locked entry, or implied for an
                                entry without uops
EntryInWindow_A                 a recorded or compared entry lies in the table, at most
                                six places after the iteration's entry count
OneEntryPerBank_A               a group offers each bank of locked entries at most one
                                entry
LockKeepsBody_A                 a write in the lock cycle leaves room for a body of
                                64 uops
WrapDistMatches_A               the registered distance to the body end matches the cursor
ReplayFlagMatches_A             the replay flag register matches the loop state
XferOnlyHeld_A                  only held uops transfer
RebuiltHeld_A                   the rebuilt fields of a waiting uop do not change
LockedBodyInLimits_A            a locked body has 1 to 64 uops and 1 to 64 entries with uops
CursorInBody_A, StreamInBody_A  the cursor and its entry lie inside the body
BodyEndsAtEntry_A               the last body uop ends an entry
CarriedStreamKept_A             the stream entry after an entry with a carry-out is
                                never found different
TakeMatchesLoad_A               the taken entry count is that of the stream entries
                                whose first uop is loaded
RefusedIdle_A                   a refused loop head is kept only while detection is
                                idle
ExitAtBoundary_A                the replay exits after the last uop of an entry
LockFromCompare_A               a lock comes from compare with the output register held
ExitOnce_A, LockPulse_A         pulses last one cycle, a lock pulse comes with active
ExitNotCarried_A                an exit record never has a carry-out
ReplayKeepsStorage_A            no write and no pointer move during a replay
LockEndsGroup_A                 nothing is loaded in the lock cycle
ReplayOnlyFromBuffer_A          a replay cycle loads only replayed uops
ReplayLoadsNoPath_A             no uop of the paths is loaded during a replay
LoopEventsOnlyReplayed_A        an output group is replayed or not, never mixed
ReadRowMatches_A                the registered port A row of each bank is the row of the
                                read position
ReplayBaseMatches_A             the registered cursor position is the body head plus the
                                cursor
==============================  ==============================================================

``flu_ftq_loop`` checks that only presented entries are taken
(TakeOnlyPresent_A), that a lock comes while idle (LockWhenIdle_A), that an
exit comes while active or with a restart (ExitWhenActive_A), that an exit
record has no carry-out (ExitNotCarried_A) and that fetch follows the stream
only with an empty request register (FollowIdle_A).

9 Unit test
===========

The testbench (``dv/unit/uop_queue/tb_uop_queue.sv``) runs in two parts on
seeds 1, 2 and 3 (``make unit-uop_queue``). The first part is the queue's
random test with the loop buffer off: random uops and FTQ entries, rename
backpressure, flushes, a reset in mid-traffic with a write in the first
cycle after it, and a check that an empty queue delivers in one cycle. It
shows that the queue behaves as before when the loop buffer is off.

The second part turns the loop buffer on and plays the predictor, the FTQ,
its loop side and the delivery paths from a program of entries. The
expected rename stream is every allocated entry's uops in FTQ order, so a
uop lost or duplicated by a lock, a replay or an exit fails the run. A loop
model written from this chapter checks every lock point (the start of an
iteration, at least the fourth, of a loop that the rules of section 3.1
allow, exactly the fourth for loops entered after more than 64 uops of
straight code that follow no refused loop, and at least the fifth for loops
that follow one), every stream entry taken (the next body entry, final),
every exit pointer (the first new entry that the body does not predict, moved
before a chain of entries with a carry-out) and every exit record against the
program. While the disable bit is set, it checks that no entry is taken at an
entry boundary after an entry without a carry-out, the replay being inside an
entry once a uop of that entry was presented to rename. With rename always ready and the paths at up to
six uops per cycle, every lockable loop must lock. The scenarios are listed
in the following table.

=============================  ================================================================
scenario                       content
=============================  ================================================================
lock sizes                     loops of 3, 5, 6, 7, 12, 17, 24, 40, 63 and 64 uops lock, loops
                               of 65 and 70 uops do not, with the paths at up to six and up
                               to eight uops per cycle
never locked                   a ROM uop, a sync uop, a fault uop, a nonzero net stack delta,
                               a vtype that changes between iterations and a vsetvl
refused fill                   loops refused in every pass, 24 iterations each, from paths of
                               eight uops per cycle: blocks of 12 to 15 uops that each end
                               with a taken jump to the next (eight blocks of 105 uops and
                               seven of 90), bodies of 65 and 130 uops, a ROM uop, a fault
                               uop, a net stack delta, a vtype that changes, a vsetvl and a
                               chain of three carry-outs. Rename must be filled at least 5.6
                               of 6 slots per cycle from the seventh iteration to the third
                               last
mid-body exit                  bodies of two to four entries with carried instructions and
                               vtype and stack changes inside the body, left by a different
                               prediction inside the last iteration, with and without rename
                               backpressure
many entries                   64-uop bodies of 21, 48, 64 and 128 entries (the largest, 64
                               one-uop entries each after an entry without uops) lock, a
                               65-uop body of 54 entries does not, and bodies of 25 and 29
                               entries are left at an entry after an entry without uops
carry chains                   bodies whose entries all end with a carried-out first half but
                               the closing one: chains of two entries lock, also left inside
                               the last iteration, and chains of three to five never lock
flushes                        a back-end flush 0 to 71 cycles after the lock, covering every
                               cursor position of the bodies used
disable bit                    set 0 to 20 cycles into a replay of a body of one to three
                               entries and cleared later, and set before a loop is seen
fusion disable                 bodies of one to three entries with fused pairs, 120
                               iterations, fusion turned off whole or for the body's pair 0
                               to 20 cycles into a replay, or 0 to 8 cycles after the loop's
                               first uop reaches rename while fused iterations still fill the
                               FTQ. Entries allocated after the write hold the pair unfused,
                               and the loop must still lock
decode redirects               pulses during detection, the loop still locks
reset in replay                a reset 0 to 12 cycles into a replay, a write in the first
                               cycle after it
=============================  ================================================================

The run fails unless at least 20 locks, 10 exits, 20 flushes and two resets
during a replay, rename backpressure during a replay, an exit moved before a
carry-out, a mid-body exit, an exit by the disable bit, a locked body of
128 entries, a refused chain of three, the refused fill loops and fusion
turned off both in a replay and before a lock were seen. The
counts of one run of each seed are given in the following table
(``make unit-uop_queue``).

====  =====  =====  ==============  ======================  ====================  ================
seed  locks  exits  replayed uops   flushes, resets         exits moved, mid-     fusion off in a
                                    in replay               body, by disable      replay, before
                                                            or fusion stop        a lock
====  =====  =====  ==============  ======================  ====================  ================
1     218    121    60,436          93, 4                   9, 33, 28             9, 7
2     218    122    61,517          92, 4                   10, 37, 28            10, 6
3     219    123    60,761          92, 4                   7, 35, 29             10, 6
====  =====  =====  ==============  ======================  ====================  ================

10 Results
==========

The figures of the following table were measured at seed 1 with the
back-end model always ready, the hot loops in cycles. The target is the
specification's.

==================================  ===========  ==============================  ==========================
figure                              target       measured                        make target
==================================  ===========  ==============================  ==========================
hot loop, loop buffer and uop       5.6 of 6     6.000 slots, every measured     ``top-tests``, hot_loop_lb
cache on, rename slots filled                    uop replayed
hot loop, loop buffer on, uop       5.6 of 6     6.000 slots, every measured     ``top-tests``,
cache off                                        uop replayed                    hot_loop_lb_legacy
loop body of 59 uops in 20 FTQ      every uop    every uop, 2.950 slots          ``top-tests``,
entries                             replayed                                     lb_many_entries
hot loop of 15 uops in three        5.6 of 6     6.000 slots, every measured     ``top-tests``,
entries, the one with a carry-out                uop replayed                    hot_lb_wrap_carry
third at the loop wrap
hot loops of 25, 33 and 40 uops     5.6 of 6     6.000 slots each, never         ``top-tests``,
whose entries all carry out but                  locked, every measured uop      hot_lb_half_25,
the closing one                                  from the uop cache              hot_lb_half_33,
                                                                                 hot_lb_half_40
hot loops of 105 and 90 uops in     5.6 of 6     6.000 slots each, never         ``top-tests``,
eight and seven blocks of 12 to 15               locked, every measured uop      hot_lb_long_105,
that each end with a taken jump                  from the uop cache              hot_lb_long_90
hot loop of 52 uops in four blocks  5.6 of 6     6.000 slots, never locked,      ``top-tests``,
whose stack delta falls by 8 a                   every measured uop from the     hot_lb_sp_delta
pass                                             uop cache
hot loop of 52 uops in four blocks  5.6 of 6     2.409 slots, never locked,      ``top-tests``,
with a CSR read                                  missed, the same with the loop  hot_lb_csr
                                                 buffer off
==================================  ===========  ==============================  ==========================

The cell counts and worst setup slack at 2.5 ns of the unit and of its
modules built alone are given in the following table (``make synth-unit``,
``UNIT=flu_uop_queue`` for the unit and ``UNIT_FILES`` naming the module with
the modules below it otherwise). The ports of a module built alone carry the
port budgets of ``flu.sdc``, so its slack does not time the paths between
the modules. The first columns are the RTL with the locked entries in one
array of 64 read at any place, two storage read ports and the PC rebuild
ahead of the output register, the last ones this RTL.

==========================  ============  ==========  ============  ==========
module                      cells before  slack       cells after   slack
==========================  ============  ==========  ============  ==========
``flu_uop_queue``           216,358       +35.0 ps    143,639       +132.6 ps
``flu_uop_queue_loop``      111,277       +136.0 ps   51,886        +52.4 ps
``flu_uop_queue_table``     in the loop               37,588        +178.4 ps
``flu_uop_queue_replay``    23,191        +79.5 ps    9,697         -74.5 ps
``flu_uop_queue_stream``    21,150        +3.0 ps     5,825         -69.1 ps
``flu_uop_queue_xfer``      4,016         +464.3 ps   4,118         +389.7 ps
==========================  ============  ==========  ============  ==========

The replay figures include the stream, and the loop's include every module
but the queue. The table was built with ``FLU_TIME_RESET=1``, because it has
no register with an asynchronous reset, and its figure includes every bit
of its one-place read, of which the stream uses 26. The worst paths of the
replay and the stream alone start at the locked entry count, a register of
the loop. The unit holds 32,518 registers and 20,903 um2 after, against
31,371 and 30,794 um2 before. Before, the stream read the 64 locked entries at nine places, and the loop
wrote them from seven places and compared them at seven. Most of the remaining cells are in the queue storage, 128 uops of
154 bits in flops with their write selects and port A's reads, and in the
64 locked entries of 128 bits. A RAM macro of the library has one port,
which cannot serve the storage's eight writes and reads of six uops in one
cycle, nor the locked entries' reads at up to seven places.

No FTQ read lies on the load of the output register any more. The FTQ is
read for the held group, so the PC rebuild starts at the output register,
and the rename cut is judged from the uops, so the write port's bypass
reaches the queue pointers and port A's rows through the cut and the count
only. The lock's room check uses the held count without the writes of the
cycle. In the unit run the worst path, to port A's rows, starts at the
loop's uop count (+132.6 ps), where before it started at the write valid
input (+35.0 ps). The worst path inside the stream runs from its registered
entries to the expected fields (+172.8 ps), and the worst path from
``lb_entry_i`` ends at the stream's exit record (+297.0 ps). The estimate of
the layout meets the clock with 86 ps to spare. Small changes of the RTL move
these figures by more than 100 ps either way. ``make synth`` of the whole
block was not run on this RTL.

By the rough count that synthesis logs, 40 % of the gates come from the
queue storage and 20 % from the locked entries and their reads. The unit
therefore misses its budget of 100,000 cells by about 44,000, which is more
than the locked entries take in all.

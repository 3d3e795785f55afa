.. ============================================================================
.. bpu.rst
.. Branch prediction unit
.. ============================================================================

======================
Branch prediction unit
======================

1 Design
========

The branch prediction unit (``flu_bpu``) looks at three consecutive 32-byte
windows per cycle and writes one FTQ entry per window up to the first
predicted-taken control transfer, so it allocates one to three entries per
cycle. A prediction runs through three stages. BP0 picks the next PC,
searches the L0 BTB and allocates provisional entries. BP1 reads the main
BTB and the bimodal counters and corrects the entries when a taken branch
was missed by the L0 BTB. BP2 adds the tagged TAGE tables, the indirect
target table and the return address stack, and writes every entry final.

The unit is made of the modules in the following table. Table formats,
hash functions and pipeline records are in ``flu_bpu_pkg``.

==================  ==============================================================
module              content
==================  ==============================================================
``flu_bpu``         next-PC select, BP0 and BP1, history, update buffer and
                    engine, table sweep
``flu_bpu_bp2``     BP2 registers, final end, final entries, RAS operation, L0
                    refresh
``flu_l0_btb``      32 taken branches in flops, fully associative
``flu_btb``         main BTB, four banks of one 256 x 256 macro each
``flu_tage``        bimodal counters and six tagged tables, four banks each
``flu_ind_pred``    indirect target table, 512 entries
``flu_ras``         return address stack, 32 entries in flops
==================  ==============================================================

Window address bits [6:5] select the bank of the main BTB, the bimodal
table and the tagged tables. Three consecutive windows always fall in three
different banks, so every bank is read by at most one window in a cycle and
one bank is free in every predicting cycle.

2 Ports
=======

The unit has the FTQ ports of the interface chapter and the signals in the
following table. Outputs marked registered come from flops. All other
outputs are combinational from stage registers and the restart port.

======================  ===  ================  =====================================================
signal                  dir  type              meaning
======================  ===  ================  =====================================================
``cfg_i``               in   ``cfg_t``         disable bits ``l0_btb_off``, ``tage_off``,
                                               ``ind_off``, ``ras_off``
``bp_alloc_*``          out  ``bp_window_t``   provisional entries in BP0, contiguous from bit 0
``bp1_update_*``        out  ``bp_update_t``   BP1 correction, always with ``overrides`` = 1
``bp2_update_*``        out  ``bp_update_t``   final entries of the group allocated two cycles
                                               earlier, contiguous from bit 0
``bp_restart_*``        in   ``bp_restart_t``  restart, used in the cycle it is valid
``bp_train_*``          in   ``bp_train_t``    one retired entry per cycle
``bp_train_ready_o``    out  logic             low in reset and while the update buffer is full
                                               after the sweep (registered)
``bp1_override_o``      out  logic             BP1 override in this cycle
``bp2_override_o``      out  logic             BP2 override in this cycle
``sweep_busy_o``        out  logic             table sweep after reset (registered)
======================  ===  ================  =====================================================

``sweep_busy_o`` is the only port added to the interface contract.

3 Pipeline
==========

3.1 Stages
----------

A group is the set of entries that one BP0 cycle allocates. The work of each
stage is given in the following table.

=====  ===========================================================================================
stage  work
=====  ===========================================================================================
BP0    next PC select, L0 BTB search of three windows, provisional entries, launch of the BTB,
       bimodal and tagged-table reads of the three windows
BP1    BTB tag compare, bimodal direction, first taken transfer, return target from the RAS top,
       compare with BP0, indirect table read for an indirect end, tagged-table compare and
       provider select per parcel, first taken way of each window under the final direction
BP2    group mask on that way, indirect and return targets, compare with BP1, final entries
       with checkpoint and meta, RAS push or pop, L0 refresh request
=====  ===========================================================================================

The next PC is chosen in the priority order restart, BP2 override, BP1
override, BP0 prediction. A restart is used in the cycle it is valid. The
L0 BTB compares both the running PC and the restart PC, and the restart
valid selects the result, so that it does not wait for the tag compare.
Each entry keeps its tag moved back by one and by two windows in flops,
written at install, so neither the PC nor the entry passes an adder before
the compare. The first hit of a window is picked with an order of the
entries by parcel that is formed from the entries alone. BP0
reads the tables in every cycle in which it has a PC and the sweep is done,
whether or not the FTQ takes the group, because the FTQ ready depends on
the overrides of the same cycle and would hold back the macro enables. The
other sources come from registers written in the previous cycle. BP0 never
allocates in a cycle with a BP1 or BP2 override, and a BP2 override also
drops the group in BP1.

3.2 Taken-branch cost
---------------------

The cost of a taken transfer depends on the stage that finds it, as listed
in the following table. A bubble is a cycle in which BP0 allocates nothing
although the FTQ is ready.

=======================================================  =======
taken transfer found in                                  bubbles
=======================================================  =======
L0 BTB with the right target                             0
main BTB with bimodal direction, missed by the L0 BTB    1
tagged tables or indirect table only                     2
=======================================================  =======

Returns are found by the L0 BTB but take their target from the RAS in BP1,
so a return whose target differs from the last one seen costs one bubble.

3.3 Group end
-------------

Each stage finds the end of the group in the same way. A BTB way is a
candidate when its tag matches, its window belongs to the group and, for
the first window, its parcel is at or after the start parcel. After a
restart with ``stale_start`` = 1 the parcel must lie after the start parcel,
in the L0 BTB and in the main BTB, until the group is allocated. Decode sets
the flag when it refetches a straddling instruction whose first parcel was
predicted as an end, and the record there would otherwise end the new entry
at the same parcel again. A candidate ends the group when it is not a
conditional branch or when its direction is taken. The first such candidate
in window order and then in parcel order is the end. When there is none,
the last window of the group ends not taken at parcel 15. BP1 compares its
end with the BP0 end and BP2 compares with the BP1 end. A difference in end
window, taken flag or, for a taken end, in parcel, type or target is an
override of the entry at the new end.
BP1 compares every candidate way with the BP0 end, and BP2 every candidate
way with the BP1 end and with the L0 end, in parallel with the search. Each
selects the result of the chosen way, so that the override does not wait
for the target select. The final direction is known at the end of BP1, so
BP1 also finds the first taken way of each window under it, and BP2 only
clears the windows after the BP1 end. The BP2 override therefore starts
from registers and does not wait for a search. The history after a BP2
override is selected from three shifted copies by the end window.

4 Tables
========

4.1 Sizes
---------

The tables and their storage are given in the following table.

===============  =================  ============================  ======================================
table            entries            storage                       entry
===============  =================  ============================  ======================================
L0 BTB           32                 flops                         20-bit window tag and two moved
                                                                  copies, parcel, type, target
main BTB         4 x 256 x 4 ways   4 macros of 256 x 256         valid, 9-bit tag, parcel, type, target
bimodal          4 x 256 x 32       4 macros of 256 x 64          2-bit counter
tagged, each     4 x 256 x 4 slots  4 macros of 256 x 64          valid, 10-bit tag, 3-bit counter,
                                                                  2-bit useful counter
indirect         512                8 macros of 512 x 8           valid, 16-bit tag, target
RAS              32                 flops                         return address
update buffer    4 records          flops                         ``bp_train_t``
===============  =================  ============================  ======================================

Targets are stored as address bits [47:1]. A BTB way records a transfer by
the window that holds its last parcel and by that parcel.

4.2 Index and tag functions
---------------------------

In the following table ``w`` is the window address (pc[47:5]), ``p`` the
last parcel of the branch, ``h`` the global history of the window and
``fold(x, n)`` the XOR of ``x`` cut into ``n``-bit pieces. The bank of
every banked table is w[1:0].

=============  =================================  ===============================================
table          row index                          tag
=============  =================================  ===============================================
main BTB       w[9:2]                             fold(w[42:10], 9)
bimodal        w[9:2], counter {w[10], p}         none
tagged ``i``   w[9:2] ^ w[17:10] ^ fold(h, 8)     w[23:14] ^ fold(h, 10) ^ (fold(h, 9) << 1)
                                                  ^ p[3:2], slot p[1:0]
indirect       w[8:0] ^ (p << 5) ^ fold(h, 9)     w[24:9] ^ (p << 12) ^ fold(h, 16)
L0 BTB         fully associative                  w[19:0] and p
=============  =================================  ===============================================

The tagged tables use the newest 4, 7, 12, 21, 37 and 64 history bits. The
indirect index uses the newest 16 bits and its tag the newest 24. A window
``k`` of a group uses the group history shifted left by ``k``, because the
windows before it ended not taken.

5 History and checkpoints
=========================

The global history holds one bit per FTQ entry, 1 for an entry that ends
taken and 0 otherwise, newest in bit 0. BP0 shifts in the bits of the
entries it allocates, and a BP1 or BP2 override rebuilds the history from
the group history and the corrected end. Every BP2 update carries the
checkpoint of its entry: the history before the entry, the RAS pointer and
the RAS top value.

The shift of an allocated group is not applied when the group fires. The
history register keeps the history before the group, with the number of
bits to shift (its last window plus one) and the bit to shift in, and the
history is shifted when it is read in the next cycle. The L0 hit window,
which sets the shift, arrives late in BP0 and would otherwise select every
one of the 64 history bits, while the shift at the read starts from
registers and is done long before a restart's checkpoint arrives.

A restart with ``apply`` = 0 restores the checkpoint. With ``apply`` = 1 it
also shifts in ``taken`` and updates the RAS, pushing ``return_addr`` for a
taken call and popping for a return. The RAS restore writes the top value
back at the checkpointed pointer, which repairs a wrong-path pop followed by
a push. Deeper wrong-path damage is not repaired.

The RAS is pushed and popped only by BP2 final predictions. BP1 reads the
top after the operation of the BP2 group in the same cycle. The top entry
and the one below it are also held in registers of their own, so that the
target compares do not wait for a read by pointer.

6 Update policy
===============

6.1 Update buffer
-----------------

A training record is dropped on arrival when it cannot change a table: it
was not mispredicted, its end, taken flag and target bits [20:1] equal the
BP2 prediction kept in the meta, its taken end hit the BTB, an indirect end
hit the indirect table, and every conditional branch in it was predicted by
a saturated counter. Other records enter the update buffer.

A restart with ``stale_start`` = 1 also makes a record of its own. It starts
and ends at the restart's start parcel, not taken and without transfers, so
the merge clears the BTB ways at that parcel and changes no counter. It
enters the buffer in the first cycle in which the buffer has room and
retire pushes nothing, and a later such restart replaces it while it waits.
Until it is written, a group that starts earlier in the window can still
end at the stale record, and decode then corrects that entry again.

Rows are read, merged and written whole, because the macros have no write
mask. The engine reads every table row of the record's bank in one cycle,
merges the record in the next cycle and writes the rows back in a later
cycle. The record's bank, window, tags, conditional branches and outcome
are registered in the read cycle, so the merge starts at flops and not at
the buffer read. The head of the buffer stays in place until the write, so
the registered facts are those of the record being merged. The read and the write each need a cycle in which BP0 does not read
that bank, and the indirect write also needs a cycle in which BP1 has no
valid indirect way, since the BP1 end is found too late to gate the table
enables. When the buffer is full and the engine waits for its bank, BP0
gives up one prediction cycle, and the indirect lookup of that cycle is
skipped. Records for the same row are therefore applied in order, and
predictions between the read and the write see the old row. A restart cycle
is never given up, because it lies on the mispredict path.

6.2 Table rules
---------------

The record's conditional branches are the transfers that decode reported
before the end, and the end itself when it is a branch or a not-taken
transfer. The rules applied in the merge are given in the following table.

===============  ====================================================================================
table            rule
===============  ====================================================================================
main BTB         Ways of the record's window at a parcel of the entry where decode reported no
                 transfer are cleared. A taken end is written into its own way, or else into the
                 first free way, or else into a round-robin victim.
bimodal          A conditional branch without a tagged provider moves its counter toward the
                 outcome. With TAGE off every conditional branch does.
tagged           One branch per slot is trained, the last one. The provider counter moves toward
                 the outcome. Its useful counter moves toward agreement when its prediction differs
                 from the alternative. A wrong prediction allocates in the lowest table above the
                 provider whose useful counter is 0 (counter 4 for taken, 3 for not taken), or else
                 decrements the useful counters above the provider.
indirect         A taken indirect end that was mispredicted or missed writes its tag and target.
L0 BTB           Written from BP2. A taken end that the L0 BTB did not predict with the same
                 parcel, type and target is installed or refreshed. An L0 branch that BP2 found not
                 taken is removed.
===============  ====================================================================================

The prediction at training is recomputed from the rows as read, not taken
from the meta.

7 Configuration
===============

The disable bits of ``cfg_i`` are sampled in BP0 and travel with the group,
so a change applies from the next group, which starts at an entry boundary.
Their effects are given in the following table.

===============  ==========================================================================
bit              effect
===============  ==========================================================================
``l0_btb_off``   no L0 search and no L0 install
``tage_off``     direction from the bimodal counters alone; tagged tables are not trained
``ind_off``      no indirect lookup; indirect targets come from the BTB
``ras_off``      no push or pop; return targets come from the BTB
===============  ==========================================================================

8 Reset and sweep
=================

Reset clears the control state, the L0 valid bits and the RAS. The tables
are then cleared by a sweep of 512 cycles, writing one row of every bank
and of the indirect table per cycle (bimodal counters to weakly not taken).
``bp_train_ready_o`` is low in the first cycle after reset. The unit
allocates nothing until the first restart, which it takes in any cycle,
also the first after reset. During the sweep the unit predicts sequential
windows and reads no table, and the update buffer waits. A training record
that finds the buffer full during the sweep is accepted and dropped, so
``bp_train_ready_o`` stays high and retire is never held back by the sweep.

9 Assertions
============

Each module carries concurrent assertions. They check that allocations and
BP2 updates are contiguous, that allocation needs ready and never meets an
override, that nothing is allocated before the first restart, that the first
allocation of a restart takes ``next_ftq``, that the update buffer count
stays in range and a steal happens only when it is full, that an update
never uses a bank read by BP0 in the same cycle, that the sweep runs alone,
that the indirect table is never read and written together, that the L0
BTB holds no duplicate and selects one entry, that a group with a stale
start parcel ends neither in BP0 nor in BP1 at that parcel, and that
outputs are known when valid.

10 Unit test
============

10.1 Testbench
--------------

``dv/unit/bpu/tb_bpu.sv`` contains an FTQ model and a program model. The
program model holds the control transfers of small synthetic programs
(4-byte instructions) and their behaviour: branch patterns by period and
taken count, or pseudo-random, direct jumps and calls, returns from the
architectural call stack and indirect jumps cycling through three targets.
The FTQ model accepts allocations, applies BP1 and BP2 updates with their
truncation, executes final entries in order after a set delay against the
program, sends a restart with the entry checkpoint on every mispredict,
retires and trains one entry per cycle. Decode cuts at direct jumps are
trained without the mispredict flag, as the FTQ does.

Every executed entry must start at the program PC and carry the history of
the architectural entry sequence. Every cycle without allocation, with the
FTQ ready and no override, must have the update buffer full. Taken-branch
cost is measured in cycles between the allocations of a taken entry and of
its successor, minus cycles without ready.

10.2 Cases
----------

The cases and their expected results are given in the following table.

============================  ==========================================================================
case                          expected
============================  ==========================================================================
idle, first-cycle restart     no allocation before the first restart; three entries in the first cycle
                              after reset; no taken prediction during the sweep
retire during the sweep       a loop that mispredicts in every pass from the first cycle after reset:
                              ``bp_train_ready_o`` high in every sweep cycle, at least one entry
                              executed per 6 sweep cycles
L0 loop                       every taken entry from the L0 BTB costs 0 bubbles; no mispredict after
                              warm-up
main BTB, L0 off              every taken entry costs exactly 1 bubble; after L0 is turned on, none is
                              corrected in BP1
twelve-instruction loop       one iteration per cycle with 0 bubbles at head offsets 0 to 28 in steps
                              of 4 (three windows per cycle from offset 20)
loop learning                 a trip count of 4 is learned (no exit mispredict after warm-up, BP2
                              overrides seen); with TAGE off the exit is mispredicted every time
nested calls                  six call levels, irregular branch in the deepest function, wrong paths
                              that pop and push: no return mispredict
two callers                   no return mispredict with the RAS, many with ``ras_off``
indirect                      at most 2 mispredicts in 2,000 cycles; with ``ind_off`` at least 50 more
update buffer full            random program with TAGE off: at least one prediction cycle taken by a
                              full buffer, progress continues
reset in mid-traffic          reset during a random program with backpressure, restart in the first
                              cycle after, normal execution afterwards
random                        random program, FTQ ready 60 to 100 %, random execution delay and
                              disable bits
stale start                   a jump with its record at parcel 15 of the loop window, then a restart
                              with ``stale_start`` at parcel 15: not taken in BP0 and BP2; a later
                              restart at the window start is not taken in BP2 (record cleared)
============================  ==========================================================================

10.3 Results
------------

The testbench passed on seeds 1 to 8 in the simulator (four-state,
assertions on). The measured costs are given in the following table.

==========================================  ============================  ========================
measurement                                 result                        target
==========================================  ============================  ========================
taken entry from the L0 BTB                 0 bubbles on 600 of 600       0 bubbles
taken entry from the main BTB (L0 off)      1 bubble on 300 of 300        1 bubble
twelve-instruction loop, offsets 0 to 28    297 to 298 iterations in 300  one iteration per cycle
                                            cycles, none with a bubble
==========================================  ============================  ========================

In the random case, which runs 6,000 cycles, a full update buffer took
between 9 and 830 prediction cycles depending on the seed, at seeds 1 to 8
in the simulator.

11 Limitations
==============

- The L0 BTB search and the BP1 override still reach the FTQ entry store
  late in the cycle. In ``make synth`` of the whole block the worst path
  from the unit into the FTQ gave 69.2 ps in the last run and -129.2 ps in
  the run before the bank select was made one-hot. The figures move from
  run to run (``syn/README.rst``).
- A record waits in the update buffer until its bank is free. BP0 reads its
  banks also while the FTQ is full, so when BP0 reads that bank in every
  cycle, the record waits until the buffer fills and takes a prediction
  cycle.
- Branch-dense code with many unsaturated counters fills the update buffer
  often. Each record needs two free bank cycles.
- Two conditional branches of one entry that share a tagged-table slot
  (parcels four apart) train only the later one in that record.
- Returns take their L0 target from the last install, so a return to a
  different site costs one bubble.

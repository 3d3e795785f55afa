.. ============================================================================
.. decode.rst
.. Legacy decode path: predecode, aligner, decoders
.. ============================================================================

===================
Legacy decode path
===================

1 Design
========

The legacy decode path turns fetched 32-byte windows into decoded uops. It
has three blocks. ``flu_predecode`` finds the instruction boundaries of each
window as it arrives from the I-cache. ``flu_aligner`` keeps up to four
predecoded windows (``FetchBufWindows``) and steers up to six instructions
per cycle across window and FTQ-entry boundaries. Its submodule
``flu_aligner_slots`` forms the candidate slots of the head window, the
carried instruction and the next window, and selects the six decode slots
from them by the aligner's picks, and ``flu_aligner_used`` forms the mask
of used parcels for the next cycle. ``flu_decode`` holds six
``flu_decoder`` instances (each with a ``flu_rvc_expand``), the decode stage
register and the early-redirect select. The uop format and the decode table
are given in the uop and decode specification.

The path adds no stage to the budget of the delivery pipeline. The cycles
below count from a back-end redirect that is valid at the top port in
cycle 0.

=====  =====================================================================
cycle  work
=====  =====================================================================
3      fetch response registered by the I-cache, predecode, buffer write
4      aligner: entry read, steering, slot register
5      decode: RVC expansion, decode, redirect select, stage register
6      ``dec_o`` and ``dec_redirect_o`` valid for the sequencer and the FTQ
=====  =====================================================================

2 Ports
=======

2.1 flu_predecode
-----------------

The predecode block is combinational. Its ports are listed below.

=====================  ===  ===============  ========================================
port                   dir  type             use
=====================  ===  ===============  ========================================
fetch_resp_valid_i     in   logic            window from the I-cache
fetch_resp_i           in   fetch_resp_t
fetch_resp_ready_o     out  logic            equal to ``win_ready_i``
fetch_flush_i          in   fetch_flush_t    drops a window that the flush covers
win_valid_o            out  logic            predecoded window to the aligner
win_o                  out  pd_window_t      (``flu_decode_pkg``)
win_ready_i            in   logic            fetch buffer has room
=====================  ===  ===============  ========================================

2.2 flu_aligner
---------------

The aligner ports are listed below.

=====================  ===  ===============================  ==============================
port                   dir  type                             use
=====================  ===  ===============================  ==============================
win_valid_i            in   logic                            from ``flu_predecode``
win_i                  in   pd_window_t
win_ready_o            out  logic                            fewer than four windows held
align_info_ptr_o       out  ftq_ptr_t [FetchBufWindows]      registered FTQ read pointers
align_info_i           in   ftq_info_t [FetchBufWindows]     read in the same cycle
slot_valid_o           out  logic [DecodeWidth]              contiguous from slot 0
slot_o                 out  inst_slot_t [DecodeWidth]        registered
slot_ready_i           in   logic                            whole group
carry_out_valid_o      out  logic                            pulse, see section 4.2
carry_out_ftq_o        out  ftq_ptr_t                        entry ending in an open half
fetch_flush_i          in   fetch_flush_t
=====================  ===  ===============================  ==============================

2.3 flu_decode
--------------

The decode stage ports are listed below. All outputs come from registers.

=====================  ===  ===============================  ==============================
port                   dir  type                             use
=====================  ===  ===============================  ==============================
slot_valid_i           in   logic [DecodeWidth]              from the aligner
slot_i                 in   inst_slot_t [DecodeWidth]
slot_ready_o           out  logic                            skid register empty and no fault
                                                             stop (registered)
dec_valid_o            out  logic [DecodeWidth]              contiguous from slot 0
dec_o                  out  dec_uop_t [DecodeWidth]
dec_ready_i            in   logic                            whole group
dec_redirect_valid_o   out  logic                            pulse
dec_redirect_o         out  dec_redirect_t
dec_cf_valid_o         out  logic [DecodeWidth]              pulse per control transfer
dec_cf_o               out  dec_cf_t [DecodeWidth]
flush_all_i            in   logic                            clears the stage register
fetch_flush_i          in   fetch_flush_t
context_i              in   context_t                        ``priv`` for the checks of section 5.1
cfg_i                  in   cfg_t                            not used by decode
=====================  ===  ===============================  ==============================

3 Predecode
===========

A parcel whose bits [1:0] are 11 starts a 32-bit instruction. Each parcel
maps the state before it (instruction start or second half) to the state
after it, and a parcel ahead of the window's start parcel forces a start.
These maps are composed by a parallel prefix of four levels, so all 16
boundaries are known without a ripple through the window. Two masks leave
the block: ``mask_start`` for a window entered at its start parcel and
``mask_carry`` for a window whose parcel 0 is the second half of an
instruction carried in from the window before. The aligner picks one of the
two when it enters the window.

The response fields ``ic``, ``next_ic`` and ``redirect`` are not used.

4 Aligner
=========

4.1 Steering
------------

Each fetch response holds one window of one FTQ entry. The aligner steers
from the head window of the fetch buffer and the window after it. Per
cycle it takes the first six instruction starts, in order, from the head
window from its current position up to the entry's end, the carried
instruction between the two windows, and the second window up to its
entry's end. Both windows are retired in one cycle when all of their
instructions have been steered. The output is registered and moves only when
the decode stage takes the whole group.

The aligner steers an instruction only when its entry reads
``final_end`` = 1, so a BP1 or BP2 correction can never move an end past an
instruction that has already left. An instruction belongs to the entry whose
window holds its last parcel. Each slot is filled as follows.

================  =========================================================
field             value
================  =========================================================
inst              the encoding, a 16-bit one in bits [15:0] with [31:16] = 0
rvc               1 for a 16-bit instruction
ftq               pointer of the owning entry
offset            parcel of the first half in the owning entry's window, or
                  -1 for an instruction carried in from the window before
pc                address of the first parcel
entry_end         the instruction's last parcel is at or past the entry's end
pred_taken        ``entry_end`` and the entry is predicted taken
pred_target       the entry's target
fault             fetch fault of the window that failed, else ``FF_NONE``
fault_next_page   the fault belongs to the second half on the next page
end_split         see section 4.3
================  =========================================================

4.2 Carried instructions
------------------------

When an entry ends at parcel 15 without a taken prediction and parcel 15
starts a 32-bit instruction, that instruction is carried. Its second parcel
comes from the next window in the buffer, which must belong to the next FTQ
entry, or from ``next_parcel`` of the same response. It is steered as part
of the next entry with offset -1 and ``pc`` at parcel 15 of the first
window, and the next window is then entered through ``mask_carry``. Read
port 1 points at the entry after the head when no second window is held, so
the instruction can leave before the next window arrives.

A redirect to parcel 15 therefore costs no extra cycle when the I-cache sends
``next_parcel``. The carried instruction leaves the aligner in the cycle
after its window, as the first instruction of any other redirect does.

Every window whose entry ends with an open first half is reported on
``carry_out_valid_o`` with its entry's pointer, in the cycle in which the
carried instruction appears at the aligner's output, for the carry-out flag
of that window. ``carry_out_ftq_o`` holds the pointer of the last report
until the next one (zero after reset), so that a consumer can sample it
later than the pulse.

4.3 Predicted ends that split an instruction
--------------------------------------------

A predicted-taken end on the first parcel of a 32-bit instruction can only be
a false BTB hit, because the BTB records a branch at its last parcel. The
aligner then marks the slot with ``end_split`` and ends the entry there.

* Below parcel 15 the whole instruction is in the window and is steered
  with ``end_split`` = 1, ``entry_end`` = 1 and ``pred_taken`` = 1.
* At parcel 15 only the first half exists on the predicted path. The slot
  holds that half (``inst`` = {16'b0, parcel}, ``rvc`` = 0, offset 15) and is
  not an instruction. The decode stage drops it and redirects.

4.4 Faults
----------

A window with a fetch fault gives one fault slot at its first instruction
position (``rvc`` = 1, ``inst`` = 0, ``entry_end`` = 1, ``pred_taken`` = 0).
A carried instruction whose second window failed gets the second window's
fault, ``rvc`` = 0 and ``fault_next_page`` = 1 when that window starts a new
4 KiB page. The aligner steers nothing after a fault slot until a flush
removes the faulting entry.

4.5 Flushes
-----------

A flush with ``all`` = 1 empties the buffer and the output register and
clears the steering state. A flush with ``all`` = 0 keeps the buffered
windows and slots older than ``from``, and the aligner goes on steering the
kept windows in the same cycle. A BP2 override of the first entry after a
redirect therefore costs no cycle on the mispredict path. A carry that
belongs to an entry older than ``from`` survives, even with an empty buffer,
because its window may still be on the way.

4.6 Requirements on the FTQ and the I-cache
-------------------------------------------

The aligner relies on the rules below, and assertions check those that it can
see.

* ``align_info`` of a free entry reads ``final_end`` = 0.
* Consecutive responses are consecutive FTQ entries, except where the other
  delivery path took entries in between.
* A response with ``next_valid`` has start parcel 15, and the next entry is
  fetched on the legacy path.
* An entry that follows a carried instruction starts at parcel 0, and its
  ``start`` reads 0.
* A not-taken entry end below parcel 15 is an instruction boundary.
* ``align_info.window`` and ``start`` match the response of the same entry.

Entries whose ``start`` reads -1 (a refetch that begins with a carried half)
are not handled, and the assertion on ``start`` fires for them.

5 Decode stage
==============

The six decoders are combinational. The aligner's group is taken whenever
the skid register is empty, so ``slot_ready_o`` comes from a register and
does not depend on ``dec_ready_i``. The results are written into the stage
register when it is empty or the sequencer takes its group in the same
cycle. The skid register's data is written on every group taken, and its
valid bits are set only when the stage register keeps its group, so
``dec_ready_i`` reaches the stage register and the valid bits but not the
skid data. When the stage register is freed while the skid holds a group,
that group moves into the stage register and the skid is empty again in the
next cycle. A group therefore reaches the sequencer with no added cycle when
nothing is held, and the aligner is stopped only while two groups wait.

A slot is dropped on ``flush_all_i``, on a fetch flush with ``all`` = 1 and,
for a flush with ``all`` = 0, when its pointer is not older than ``from``.
The same partial flush clears matching uops already in the stage and skid
registers.

A fault uop (``CLS_FAULT``) of any kind is the last uop that decode
delivers until the back end redirects. The slots behind it in its group are
dropped, and ``slot_ready_o`` stays low from the next cycle until
``flush_all_i`` or a fetch flush with ``all`` = 0 whose ``from`` is not
younger than the fault uop's entry. The fetch flush of a decode redirect
does not end the stop, because it leaves the stage register and the fault
uop in it. A fault uop taken in the cycle of a partial flush is older than
that flush, because the flush drops every younger slot, so it starts the
stop whatever the flush. The stop reads the legality of the decode only through the
valid bits, so the early-redirect select does not wait for it.

Each decoder also produces the crack class of its uop (``dec_uop_t.crack``,
doc/sequencer.rst, section Design) with ``flu_seq_class``. The class is
found from the vector decoder's uop in parallel with the result select and
is 0 unless ``rom``, ``vec_crack`` or ``vset`` is set, so the sequencer
does no crack decoding behind its own slot selection.

5.1 Privilege checks
--------------------

Each decoder applies the static privilege rules of doc/interface.rst,
section 4.12, to its slot with ``context_i.priv``. Decode checks mret below
M, sret, wfi and sfence.vma at U, a CSR access whose CSR number bits [9:8]
are above the privilege, and a write to a CSR whose number bits [11:10] are
11. An instruction that fails becomes the illegal-instruction fault uop of
an unlisted encoding, with the encoding as tval, and is neither a ROM uop
nor a control transfer. The back end checks everything that needs
``mstatus`` (TSR, TW, TVM, FS, VS), the counter enables, CSR existence and
debug mode, as the table of that section divides them. The checks read only
the encoding of a 32-bit slot and the privilege (``flu_decode_priv``), so
they are formed beside the opcode decode and join the legal flag at the
end.

A new privilege comes only with a trap-and-redirect transfer, and
``flush_all_i`` clears the stage register, the skid and the input in the
cycle in which ``context_i`` changes, so no uop decoded at one privilege is
delivered at another. The uop cache keeps the privilege in its tags, and the
fill former tags every window with the context under which its uops were
decoded (doc/uop_cache.rst, section 9.3).

5.2 Reports to the FTQ
----------------------

``dec_cf_valid_o`` reports every kept uop with ``cf`` other than ``CF_NONE``
in the cycle after its group was taken, with its FTQ pointer, end parcel
(offset plus one for a 32-bit instruction, modulo 16) and type.

6 Early redirect
================

6.1 Conditions
--------------

A slot is predicted when ``entry_end`` and ``pred_taken`` are set and
``end_split`` is clear. The oldest slot in the group that meets one of the
conditions below redirects. Younger slots are dropped and the redirecting
uop gets ``entry_end`` = 1.

======================================================  ================
condition                                               kind
======================================================  ================
slot is a split first half (``end_split``, offset 15,   DRD_FALSE_HIT
``rvc`` = 0)
jal or c.j, not predicted                               DRD_MISSED_JUMP
branch or jal, predicted, pc + offset differs from      DRD_WRONG_TARGET
``pred_target``
predicted, not a legal control transfer and no fetch    DRD_FALSE_HIT
fault
``end_split`` on an instruction that is not a jal and   DRD_FALSE_HIT
has no fetch fault
======================================================  ================

A jalr is never redirected at decode, and a slot with a fetch fault never
redirects. The conditions are found from the encoding and the fetch fault
alone, without waiting for the legality of the whole decode. A legal
control transfer is a jal, c.j, a branch with funct3 other than 010 and
011, c.beqz, c.bnez, a jalr with funct3 000, and c.jr or c.jalr with rs1
other than x0. An illegal instruction at a predicted end is therefore a
false hit, and its illegal-instruction fault uop ends the entry.

6.2 Redirect record
-------------------

The record sent with the pulse is given below. ``end`` is the slot's offset
plus one for a 32-bit instruction, modulo 16.

====================  =================================  ===================  ====================
field                 missed jump, wrong target          false hit            split first half
====================  =================================  ===================  ====================
ftq, offset           the slot's                         the slot's           the slot's (15)
end_parcel            end                                end                  14
taken                 1                                  0                    0
cf                    the uop's cf                       CF_NONE              CF_NONE
target                pc + offset                        pc + length          pc
return_addr           pc + length                        pc + length          pc + 4
stale_start           0                                  0                    1
====================  =================================  ===================  ====================

A split first half cuts the entry ahead of it and refetches from its own
address, so the instruction is fetched again as a redirect to parcel 15. When
the entry started at parcel 15 the cut leaves it with no instruction. The
split half is not delivered, and the uop before it in the same group, if it
belongs to the same entry, gets ``entry_end`` = 1.

The refetch starts at the parcel that holds the false record, so without
care the predictor would end the new entry there again and decode would
repeat the redirect for ever. ``stale_start`` = 1 is passed to the predictor
with the restart. The new entry then ignores BTB records at its start
parcel, and the record is cleared (doc/bpu.rst, sections 3.3 and 6.1). Every
other false hit restarts after the instruction that holds the false end, so
the record lies inside the cut entry and is cleared when that entry trains.

6.3 Wrong-path slots
--------------------

After a redirect the decode stage drops every slot until a fetch flush with
``all`` = 1 or ``flush_all_i`` arrives, because the aligner keeps steering the
predicted path until the FTQ flushes it. A fetch flush does not clear the
stage register, so the redirecting group still reaches the sequencer.

7 Assertions
============

Each module carries assertions. The main ones are listed below.

=======================================  ==================================================
assertion                                checks
=======================================  ==================================================
SlotValidContiguous_A                    valid masks contiguous from slot 0 (both stages)
SlotHeldUntilReady_A                     aligner group stays until taken or flushed
DecHeldUntilReady_A                      decode group stays until taken or flushed
BufferCountBound_A, NoWriteWhenFull_A    fetch buffer occupancy
HeadPointer_A, NextPointer_A             registered read pointers match the buffer
HeadMatchesEntry_A, NextMatchesEntry_A   window and start agree with the FTQ entry
NotTakenEndIsBoundary_A                  not-taken ends fall on instruction ends
FollowingWindowIsSequential_A            a carry continues into the next window
FaultEndsGroup_A                         no slot follows a fault slot in a group
FaultLastInGroup_A                       no decoded uop follows a fault uop in a group
FaultCaptureStops_A                      a fault uop taken without ``flush_all_i`` starts the
                                         stop
PickOneHot_A, PickOnce_A                 each decode slot takes at most one candidate, and
                                         each candidate goes to at most one slot
RedirectPulse_A, RedirectOneHot_A        one redirect per group, one cycle long
StartIsBoundary_A and others             predecode masks are consistent
=======================================  ==================================================

8 Verification
==============

8.1 Unit tests
--------------

Two unit testbenches were run in the simulator (four-state, assertions on)
and built and run under Verilator 5.052 with ``--binary --timing --assert``.

``dv/unit/decode`` sends directed encodings of every instruction group of
the uop and decode specification (integer, M, A, F, D, system and fences,
vector configuration, arithmetic and memory, every compressed form) and
illegal encodings of 16-bit, 32-bit and 48-bit and longer forms, with
expected uops written from that specification. It runs every static
privilege rule of doc/interface.rst, section 4.12, at M, S and U (42
privilege faults among the cases). It also runs fetch faults, each
early-redirect condition (illegal instructions and fetch faults at
predicted ends among them), split ends, the squash after a redirect,
the stop after an illegal or privilege fault uop, the stop after a fault
uop taken in the cycle of a partial flush of a younger entry while the
entry of the stop before it lies past that flush, backpressure and both
flush kinds. A final part sends 3,000 groups of random encodings and
checks only the rules that hold for every encoding (operand encoding,
fault contents, flags of each class, no slot behind a fault uop).

``dv/unit/decode_ref`` sends directed and random groups at M, S and U, the
privilege chosen at random for each random group, and compares every uop
with the transaction-level reference model. It expects no uop behind the
first fault uop of a group and redirects once that uop has left decode, so
the slots behind a fault uop are not compared. Its expected uop for a system
instruction that a static privilege rule forbids is the model's
illegal-instruction fault uop, from a rule table written in the testbench.

``dv/unit/aligner`` builds a random 64 KiB stream of 16- and 32-bit
instructions and plays FTQ entries over it, with taken branches, false hits
on first halves, late final ends, BP2-style overrides with partial flushes,
redirects that reuse FTQ pointers, response gaps, stale responses in flush
cycles, decode backpressure, responses with ``next_parcel`` and pages that
fault. The expected slots are computed by the testbench from the stream and
the entries, and every carry-out report is checked against the stream. A
directed check times a straddle after a redirect to parcel 15, with and
without ``next_parcel``.

The results below are those of the seeds in each unit's ``seeds`` file, run
with ``make unit-decode``, ``make unit-decode_ref`` and ``make
unit-aligner``.

==========  =====  ===========================================================  ======
unit        seed   content                                                      result
==========  =====  ===========================================================  ======
decode      1      411 directed checks, 3,000 random groups                     pass
decode      2      411 directed checks, 3,000 random groups                     pass
decode      3      411 directed checks, 3,000 random groups                     pass
decode_ref  1      14,297 uops, 5,209 faults (219 by privilege)                 pass
decode_ref  2      14,027 uops, 5,058 faults (218 by privilege)                 pass
aligner     1      200,152 slots, 7,123 carried, 80 faults, 1,161 split ends    pass
aligner     2      202,836 slots, 5,446 carried, 114 faults, 1,001 split ends   pass
aligner     3      204,821 slots, 4,891 carried, 110 faults, 990 split ends     pass
==========  =====  ===========================================================  ======

The aligner testbench also passed with seeds 4 to 11 after the used mask
was rebuilt (section 8.3).

8.2 Throughput
--------------

The aligner testbench measures straight-line code of 50% 16-bit and 50%
32-bit instructions, with every window final at once, no fetch gaps and the
decode stage always ready. It steered 6.00 instructions per cycle on each
seed (18,065 to 18,073 instructions in 3,011 to 3,013 cycles), against the
target of 4.5. This is the aligner alone. The decode stage takes a group in
every cycle in which the sequencer is ready, so it adds no bubble.

8.3 Timing
----------

The decode and aligner paths are built so that the late signals of the
cycle only select among values formed from registers.

* The direct target of each decoder is a carry select: the low 21 bits are
  added, and the bits above are the PC's, one more or one less, written as
  prefix masks so that synthesis does not share one adder behind the
  select. The target is formed for the compressed and the 32-bit offset
  forms, each taken from the raw encoding, and the compressed flag picks
  one last, because it fans out to every offset bit and to the RVC
  expander. Each slot forms its own early-redirect record, and the first
  redirecting slot picks one by an AND-OR.
* The early-redirect conditions read the control-transfer facts of the
  encoding and the fetch fault, never the legality of the whole decode
  (section 6.1).
* The vector decoder reads the raw encoding, not the output of the RVC
  expander, because no vector encoding is compressed and the raw parcel of
  a compressed slot never holds a vector opcode. The crack class is gated
  by the vector legality alone, without the compressed and scalar checks.
* The skid data is written on every group taken (section 5), so the
  sequencer's ready reaches only the stage register and the valid bits.
* The aligner forms the used mask of the next cycle from the buffer for
  every entry end and every number of free decode slots, and the FTQ entry
  read only selects one.
* The aligner steers without the flush. A window that a partial flush
  drops is taken off the candidate picks, the retirement and the fault halt
  at their ends, and a slot of such a window keeps its data and loses its
  valid bit, so the compare of the buffered FTQ pointers with ``from``
  stays off the slot select. The used mask needs no such cut, because the
  buffer is in FTQ order and a dropped window leaves no later window kept.

The unit figures, with the port budgets at which the neighbouring units
deliver these signals in the whole block, are given in syn/README.rst,
section 5.3.

9 Known limitations
===================

* Entries whose ``start`` reads -1 are not handled (section 4.6).
* The instruction cache way of each window (``ic``, ``next_ic``) is not
  carried to the uop-cache fill, because ``inst_slot_t`` has no field for it.
* When a split first half ends an entry and the entry's last instruction left
  in an earlier group, no uop of that entry carries ``entry_end``.
* The aligner clears output slots that a flush with ``all`` = 0 covers, but
  no test reaches that case, because only final entries are steered and a
  BP1 or BP2 correction never covers a final entry.
* The aligner's slot register still waits for the FTQ entry read through
  the candidate counts and picks (syn/README.rst, section 5.3).

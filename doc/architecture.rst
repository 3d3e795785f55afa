.. ============================================================================
.. architecture.rst
.. Pipelines, storage and mechanisms of the front end
.. ============================================================================

=======================
Fluela-IFU architecture
=======================

1 Design
========

Fluela-IFU is a decoupled front end. The branch predictor runs ahead of
fetch and writes 32-byte windows, up to three per cycle, into a 64-entry
fetch target queue (FTQ). Each FTQ entry is delivered by one of two paths.
The uop cache returns up to eight stored uops per cycle. The legacy path
translates and reads the window through the ITLB and I-cache, then
predecodes, aligns and decodes up to six instructions per cycle and passes
them through the sequencer and fusion. The two paths merge ahead of the
stack-pointer tracker, which writes a 128-entry uop queue. The queue holds
the loop buffer and feeds the six rename slots. The block runs on one clock
at 400 MHz in ASAP7 (2.5 ns) with one active-low asynchronous reset, whose
release is synchronized, and has one build. The ports and their rules are
given in doc/interface.rst.

The main flow is shown below.

::

                     resolve, retire, trap and redirect
                                     |
       +--------------+   +----------v---+   entries   +----------------------+
       | flu_bpu      |-->| flu_ftq      |------------>| flu_uop_cache        |------- hits --------+
       | L0 BTB, BTB, |<--| redirect,    |             | tags, 8 way banks,   |                     |
       | TAGE, ind.,  |   | flush,       |             | fill buffer          |<-- fill --+         |
       | RAS          |   | retire       |             +----------------------+           |         |
       +--------------+   +------+-------+                                                |         |
                                 | fetch requests                                         |         |
                                 v                                                        |         |
       walker <-->  +--------------------+   +---------------+   +------------+   +-------+-------+ |
       L2 AXI4 <--> | flu_itlb           |-->| flu_predecode |-->| flu_decode |-->| flu_sequencer | |
       invalidate ->| flu_icache         |   | flu_aligner   |   | six        |   | flu_fusion    | |
                    | miss buffers,      |   | fetch buffer  |   | decoders   |   |               | |
                    | prefetch           |   +---------------+   +------------+   +-------+-------+ |
                    +--------------------+                                                |         |
                                                                                          v         v
       rename <-- flu_uop_queue (128 uops, loop buffer) <-- flu_sp_tracker <------- merge of both paths

       configuration --> flu_csr (disable bits, event lines) --> events

2 Units
=======

The units, their main modules and their storage are listed in the next
table. Sizes are package parameters with the shipped values, and the
formal build reduces them to a 4-entry FTQ, a 2-set by 2-way uop cache and
4-parcel windows.

=================  ===========================  =====================================================
unit               modules                      storage
=================  ===========================  =====================================================
FTQ and redirect   flu_ftq, flu_ftq_store,      64 entries in flops holding window address, start and end
control            flu_ftq_fetch,               parcel, predicted next PC, taken flag, branch slots
                   flu_ftq_path, flu_ftq_loop,  seen by decode, history and RAS checkpoint, vtype
                   flu_ftq_flush, flu_ftq_cut,  and stack delta at entry start, resolve record,
                   flu_ftq_tail, flu_ftq_train  uop-cache hit mark
branch prediction  flu_bpu, flu_l0_btb,         L0 BTB of 32 entries, fully associative, in flops.
                   flu_btb, flu_tage,           Main BTB of 4,096 entries in four banks selected by
                   flu_ind_pred, flu_ras        window address bits [6:5], each 256 sets x 4 ways
                                                in one 256 x 256 macro. TAGE bimodal base and six
                                                tagged tables in the same four banks. Indirect
                                                predictor of 512 entries. RAS of 32 entries in flops.
ITLB and I-cache   flu_itlb, flu_icache,        ITLB of 48 entries, fully associative, in flops.
                   flu_icache_miss,             I-cache of 32 KiB, 64 sets x 8 ways x 64 bytes. Tags
                   flu_prefetch                 and valid bits in flops, one array per way with a
                                                second read port for probes. Data in 16 single-port
                                                64 x 256 macros (way x half line). Data parity, one
                                                bit per 32-bit word, in a 64 x 8 flop array beside
                                                each macro. Eight miss buffers.
predecode and      flu_predecode, flu_aligner   fetch buffer of four windows with boundary masks,
aligner                                         carried half
decoders           flu_decode, flu_decoder x6,  none
                   flu_rvc_expand
sequencer          flu_sequencer, flu_seq_rom   ROM of system sequences (a constant table),
                                                speculative vtype, eight kept vtype returns
fusion             flu_fusion                   none
stack tracker      flu_sp_tracker               speculative delta
uop cache          flu_uop_cache and its        64 sets x 8 ways x 8 uops. In flops only what a
                   submodules, flu_uc_merge,    lookup compares and the inclusion references (96
                   flu_uc_trim,                 bits a way), and a lookup record per FTQ slot. Data
                   flu_uc_fill_port             and each way's window description in eight banks
                                                by way, each 64 rows x 1,280 bits (five 64 x 256
                                                macros), one set per row. One fill buffer of three
                                                ways. I-cache (set, way) of each FTQ entry's
                                                window for the fill.
uop queue          flu_uop_queue,               128 uops in flops in eight banks, 8 writes and 6
                   flu_uop_queue_loop           reads per cycle. The loop buffer replays from the
                                                queue storage and keeps a table of 64 locked
                                                entries in eight banks of eight rows.
configuration      flu_csr                      control registers (doc/registers.rst)
shared             flu_pkg, flu_top,            RAM wrappers place arrays over 4,096 bits in ASAP7
                   flu_ram_sp, flu_ram_flop,    fakeram macros and smaller ones in flops
                   flu_reset_sync
=================  ===========================  =====================================================

Every mechanism is built. The status of each is given below, together with
what the front end does where a part of a mechanism is missing.

===========================  ==============  ======================================================
mechanism                    status          behaviour while missing
===========================  ==============  ======================================================
FTQ, predictor, ITLB and     in the RTL      none
I-cache, predecode,
aligner, decoders, fusion,
sequencer, stack-pointer
tracker, uop queue,
configuration
uop cache                    in the RTL      a restart target in parcel 15 is served by the legacy
                                             path
loop buffer                  in the RTL      none (doc/uop_queue.rst)
===========================  ==============  ======================================================

3 Prediction pipeline
=====================

The predictor looks at three consecutive 32-byte windows per cycle and
writes one FTQ entry per window up to the first predicted-taken branch. Two
windows per cycle cannot feed the uop-cache target. A 12-instruction loop
of 4-byte instructions that starts at byte 20 or later spans three windows,
and at two windows per cycle it takes two cycles, which gives 6.0 uops per
cycle or 5.5 with one fused pair. Three consecutive windows fall in
distinct banks of the four selected by address bits [6:5].

The stages are listed below.

=====  ==========================================================================
stage  work
=====  ==========================================================================
BP0    Next-PC select (restart, BP2 override, BP1 override, L0 target,
       sequential). L0 BTB lookup of the three windows. A taken L0 hit steers
       BP0 in the next cycle with no bubble. RAM addresses are launched.
BP1    Main BTB and bimodal read of the three windows. A taken main-BTB hit that
       the L0 missed overrides BP0 (one bubble). RAS top for returns.
BP2    TAGE tag compare and provider select, indirect target. A different final
       prediction overrides (two bubbles). The FTQ entries become final.
=====  ==========================================================================

Global history is updated once per FTQ entry and is checkpointed in the
entry with the RAS top pointer and top value. Repair restores the
checkpoint of the redirecting entry and applies the redirecting branch
alone, because an entry ends at its first taken branch. The tables are
single-port. Training comes from the FTQ at retire, one entry per cycle at
most, and is written in cycles in which its bank is not read. A full update
buffer takes one prediction cycle. After reset a sweep clears the tables,
and the predictor predicts sequential fetch until it ends. The predictor
is described in doc/bpu.rst and the FTQ in doc/ftq.rst.

4 Delivery pipelines
====================

4.1 Latency budget
------------------

Both paths start in the cycle after a redirect is registered, from the
redirect PC directly and before the FTQ entry is written. Cycle 0 is the
cycle in which the redirect transfers at its port. The legacy path is
budgeted in the following table.

=====  ===================================================================
cycle  legacy path
=====  ===================================================================
1      PC select, ITLB lookup, I-cache tag read, data macro address
2      macro read, tag compare, way select, window register
3      predecode, 16 parcel boundaries from the entry offset and the carry
4      aligner, six instructions from the fetch buffer
5      decode, RVC expansion, illegal detection, uop
6      sequencer select, fusion
7      stack tracker
8      queue write, or bypass to the output register with PC rebuild
9      valid at rename
=====  ===================================================================

The uop-cache path is budgeted in the next table.

=====  ===================================================================
cycle  uop-cache path
=====  ===================================================================
1      PC select, lookup record of the entry (the target's tag compare in
       flops), data macro address
2      macro read of up to three ways, mask checks on the data rows, up to
       8 uops packed across entries
3      stack tracker, keeping the delta after each uop
4      trim to the BP2-final end, delivery check (record, vtype, carry), delta
       forwarded to the tracker, queue write or bypass to the output
       register with PC rebuild
5      valid at rename
=====  ===================================================================

Both paths meet their limits of 9 and 5 cycles with no cycle to spare, so no
stage can be added to either. The uop-cache path cannot deliver earlier,
because the entry's end is final only after BP2 in cycle 3 and cycle 4
trims the packed uops to it. The legacy path also starts in cycle 1, so a
late miss costs no more than the legacy latency. When the redirect target
is the last parcel of a window, cycle 1 also reads the next window through
the other half-line macros, the second tag read port and the second ITLB
port, so a straddling first instruction costs no extra cycle.

4.2 Steady state
----------------

The aligner steers from the fetch buffer across window and FTQ-entry
boundaries, so straight-line code is limited by the six decoders and not by
the window size. A uop-cache delivery reads up to three ways per cycle from
distinct way banks, for up to three consecutive FTQ entries, and packs up
to 8 uops per beat across entry boundaries. A 12-uop window uses two ways
of one set, which lie in different banks, and a fill picks a victim way
other than the ways of the windows filled just before it, so consecutive
windows rarely share a bank.

FTQ entries are looked up in the uop cache when they are allocated, up to
three per cycle, and each lookup leaves a record of the ways it found for
its entry. Every broadcast, commit, clear and context change that can make
a record stale fails it in the next cycle, also while the lookup or the
request is still in flight, so a request reads the ways of its record and
no tag. The unit applies the mask checks to the data rows in cycle 2, and
the merge checks the record of each entry against the tracked vtype and the
carry state. An entry that fails, and all younger entries, go through the
legacy path, which refetches from the entry start after the sequencer is
loaded with the tracked vtype. Paths switch only at entry boundaries, and
the path taking over waits until the other has delivered all older entries.
After a back-end restart both paths start on the target in cycle 1, and the
trim stage in cycle 4 decides which one continues. The path choice is
described in doc/ftq.rst, section 10.

The PC and predicted target of each uop are rebuilt at the queue output
from the FTQ (window address plus parcel offset, and the entry's predicted
next PC), so the queue and the uop cache store offsets and not PCs.

5 Uop
=====

The uop is one packed struct, ``uop_t`` in ``flu_pkg``. Its cached form is
120 bits, within the 128-bit limit, and holds the following:

* class and operation, rounding mode
* one destination and up to three sources, each a register class and a
  6-bit index
* a 32-bit immediate
* the parcel offset and length of the instruction and of the second
  instruction of a fused pair, and the fusion kind
* the micro-fused store flag, since a store stays one slot until dispatch
* the control-transfer type
* crack index and count (5 bits each) and the vector fields
* the last-uop-of-instruction flag and the tval selection of a fault uop

The rename form, ``rename_uop_t``, adds the FTQ pointer, PC, predicted-taken
flag, predicted target, vtype state and stack delta in force after the uop.
Field values per instruction are given in doc/uop.rst, crack sequences in
doc/sequencer.rst, and the rename fields in doc/interface.rst.

6 Mechanisms
============

6.1 Predecode and carry
-----------------------

A 32-bit instruction whose first half is the last parcel of a window is
carried into the next window and belongs to that window's FTQ entry, since
the BTB records a branch by the window that holds its last parcel. Its
parcel offset is then -1. A fault on the second window's translation is
given to the straddling instruction, with epc at its start and tval at the
second page. Each window records whether it ends with an open first half.
A window that starts with a carried half is cached with that start told
apart, and a window that ends with a first half is cached with carry-out set
(section 6.6). A switch into the uop cache is refused after a carry-out, so
a carried half never crosses a path switch. Details are in doc/fetch.rst.

6.2 Decoders
------------

Six decoders handle RV64GC and V. Illegal encodings become fault uops whose
tval is the encoding, a 16-bit form zero-extended. A direct jump that the
predictor missed, a wrong direct target, or a predicted branch on an
instruction that is not a branch redirects from decode. The entry is cut at
that instruction, younger FTQ entries and fetch state are dropped, and
older uops stay. The decode table is in doc/uop.rst and the decode stage
in doc/decode.rst.

6.3 Sequencer and vtype tracker
-------------------------------

Serializing system instructions (CSR access, ecall, ebreak, xret, wfi,
fence.i, sfence.vma) come from the sequencer ROM. The ROM and the vector
cracker emit up to four uops per cycle and stall legacy decode meanwhile.

Vector operations are cracked per register of their register groups,
widening, narrowing and segment forms included. The crack follows the data
dependencies of the instruction. An operation that would need a fourth
source, such as a masked multiply-add, or that reads several registers of
a group for each destination register, such as gather, slide, compress and
reductions, is cracked into chains through temporary vector registers
(``RC_VEC`` 32 to 39), so that no uop reads more than three registers. The
sequences and their counts are given in doc/sequencer.rst, section Vector
cracking.

The speculative vtype comes from vsetvli and vsetivli. A vsetvl makes the
vtype unknown under a new tag, and the next vector instruction
stalls until the vtype return of that vsetvl arrives. A return is applied
only if its vsetvl is still the youngest vtype setter decoded. A
return, applied or not, is kept until no live uop or FTQ entry carries its
tag, and a restored unknown state takes its value from the kept return.
Uop-cache lookups do not compare the vtype, and the merge fails a vector
window whose entry vtype differs from the tracked vtype or meets an unknown
one. The rules seen by the back end are in doc/interface.rst, section Stack
delta and vtype at a restart.

6.4 Fusion
----------

Fusion combines two adjacent instructions of one decode group and one FTQ
entry into one uop, up to three pairs per cycle. The second instruction
writes the destination of the first and reads it as a source, and the
destination is not x0. Compressed forms fuse as their expansions, and the
add of a shift-add pair can take its operands in either order. The pairs
and the fused uops are listed in the following table. U and I are the upper
and low immediates sign-extended to 32 bits.

==================================  ============================  ================================
pair                                fused uop                     immediate
==================================  ============================  ================================
lui rd, U / addi rd, rd, I          CLS_ALU, OP_LI                U + I
auipc rd, U / addi rd, rd, I        CLS_ALU, OP_AUIPC             U + I
auipc rd, U / jalr rd, I(rd)        CLS_JUMP, OP_AUIPC_JALR       U + I
auipc rd, U / ld rd, I(rd)          CLS_LOAD, OP_MEM_PCREL + 3    U + I
slli rd, rs1, a / srli rd, rd, b    CLS_ALU, OP_SHIFT_EXT         a in [5:0], b in [11:6]
slli rd, rs1, a / add rd, rd, rs2   CLS_ALU, OP_SHIFT_ADD         a in [5:0]
add rd, rs1, rs2 / ld rd, I(rd)     CLS_LOAD, OP_MEM_INDEXED + 3  I
==================================  ============================  ================================

A lui or auipc pair whose combined immediate U + I does not fit in 32
signed bits is not fused. This happens only for an upper immediate of
0x80000 with a negative low immediate (``lui a0, 0x80000`` followed by
``addi a0, a0, -1`` needs 33 bits).

A fused uop carries both PCs through its two offsets. A fault or
breakpoint on it makes the back end send a fusion-suppress refetch, which
decodes the pair at that PC once without fusion and bypasses the uop cache
for that entry. Single-step turns off fusion, uop-cache lookups and the
loop buffer. The configuration has a global fusion disable bit and one bit
per pair.

6.5 Stack-pointer tracker
-------------------------

The tracker keeps a signed 12-bit delta that absorbs ``addi sp, sp, imm``.
The absorbed instruction still reaches rename as an ``OP_SP_ADJUST`` uop
with no register operands, so that it retires. Integer and floating-point
loads and stores based on sp, and ``addi rd, sp, imm``, are rebased by
adding the delta to the immediate. Any other read or write of sp, or an adjustment that would
overflow the delta, inserts one sync uop (``addi sp, sp, delta``, op
``OP_SP_SYNC``) first and sets the delta to zero. A sync uop retires
separately, before the instruction it precedes, so that a fault on that
instruction keeps the adjustment.

A back-end redirect restores the echoed delta, which for a trap or
refetch is the delta after the last retired uop. The FTQ entry holds the
delta at its start for front-end refetches. When the tracker is disabled
and the current or restored delta is not zero, it still emits one sync uop
before the next uop and then holds the delta at zero.

On the uop-cache path the tracker runs in cycle 3, before cycle 4 trims the
group to the final entry end. It keeps the delta after each uop of the
group. In cycle 4 it forwards the delta after the last kept uop, or the
group's starting delta when no uop is kept, to the tracker before the
tracker processes the next group. A sync uop belongs to the instruction
that it precedes and is trimmed with it. The forwarded delta is then the
one before the sync, so the adjustment is not lost and the sync is emitted
again when that instruction is delivered.

6.6 Uop cache
-------------

The set index is window address bits [10:5]. The flop tag holds the index
of an entry of a 16-entry page table, which holds the window's 4 KiB page
number with the ASID, the global bit, the privilege and the translation
mode. The tag also holds address bit [11], the vector flag and entry vtype,
the entry parcel (with a carried-in start told apart), the end parcel and
the carry-out flag, the way's part and uop count, and the I-cache ways of
its line and of a carried half. Each way's data row holds, beside its uops,
the masks of the parcels where an instruction, a control transfer and a
direct jump end, the exit vtype and the stack deltas. Sequencer ROM output
is not cached.

A lookup hits when the tag and the entry parcel match and the FTQ entry's
end lies at or below the cached end. A predicted-taken end that is not a
control transfer, an end inside an instruction, or an unpredicted direct
jump before the end fails the entry's mask check at delivery, so that the
decoder issues the early redirect. A window takes one to three ways of one
set. The flop tags are split into four banks by set bits [1:0], sixteen
sets each, and each bank reads one set per cycle and compares its eight
ways at the bank. A bank serves first the lookups of a redirect target and
its next window, which lie in different banks and never wait, then a commit
compare that has waited two cycles, then the look-ahead lookups in FTQ
order, then the commit compare. A look-ahead lookup that loses its bank is
held and retried, and the events of the cycle in which it reads apply to
it. A commit counts as part of the fill buffer until its tag write, so
fence.i, sfence.vma and a matching broadcast cancel it and its compare sees
the commits still in flight.

The pack stage compacts the uops of the three lanes by prefix counts,
rotates them into a buffer of 40 places and reads each beat from the head
by a rotation. Uops are placed by the counts each entry keeps (the uop ends
of the data row against the entry's final end), so a beat's valid slots
stay contiguous, and a shortened entry ends the take of its cycle.

A hit whose entry ends before the cached end delivers the uops up to the
entry end only. Its carry-out is cleared, and its exit vtype is taken from
the last vtype-setting uop kept, or is the entry vtype when no such uop is
kept.

The fill buffer collects the post-fusion uops of one FTQ entry and commits
only a whole entry with no fault, no ROM uop, no vector uop cracked under a
vtype returned by the back end, and at most 24 uops. The fill former takes
the uops of the oldest entry of each legacy group at the merge, one chunk
per cycle, so an entry that starts later in a group is not filled on that
pass. An entry that holds
only the first half of a straddling instruction is cached as a window with
no uops and carry-out set. A commit that finds a valid copy of the same
window, entry parcel, context and entry vtype whose end covers the new one
writes nothing and fails no record. Otherwise it replaces any way that
already holds the same window and entry parcel, so a longer fill replaces a
shorter copy.

6.7 Inclusion and invalidation
------------------------------

Each uop-cache way records the I-cache way of its line and, when it uses a
carried half, the way of the previous line. Each I-cache eviction, line
invalidation and parity invalidation broadcasts its (set, way). The uop
cache registers the broadcast and compares it in place with the reference
ways of every way, whose sets follow from the window address. Matching ways
are left out of the lookups of the next cycle and cleared at its end, and
the records that name the line fail. A matching fill buffer is dropped in
the broadcast cycle.
The (set, way) of each window is kept per FTQ entry from its fetch
response to the fill, and a broadcast marks matching entries still in
flight, so they do not commit. A restart target served by the uop cache
fails in the trim stage when a line invalidation or a broadcast arrives
between its request and the cycle in which its first group leaves the trim
stage, because the legacy fetch of the target reads its tags again in that
time. Its uops were read before a later broadcast, so such a broadcast
no longer fails it. A window whose bytes came from a
miss buffer before its line was installed has no I-cache way and is not
filled.

The fill buffer survives mispredicts, because its content is a decoding of
current bytes, but is dropped on fence.i and sfence.vma. A line
invalidation that matches a busy miss buffer marks it so that its data is
neither written nor used, and the waiting fetch retries. fence.i clears
all I-cache and uop-cache valid bits, drops the fill buffer and the loop
buffer, and marks all busy miss buffers the same way. sfence.vma flushes
the matching ITLB entries, clears all uop-cache valid bits, drops the fill
buffer and discards an outstanding walk response. An ASID change needs no
flush, because the ITLB and uop-cache tags hold the ASID. The message
protocol behind these rules was checked with the model described in
doc/protocol_model.rst.

6.8 Prefetch
------------

The prefetcher walks FTQ entries ahead of fetch. It translates through a
second ITLB lookup port and does not start a walk, probes the I-cache tags
through their second read port and sends misses to the miss buffers,
keeping two buffers free for demand misses. A line already held in a busy
miss buffer is not requested again.

6.9 Loop buffer
---------------

A backward taken branch whose loop body of at most 64 uops is still in the
queue locks the body when two consecutive iterations have identical
windows, zero net stack delta, equal vtype at both ends and no ROM or sync
uop. The predictor keeps writing FTQ entries. Each replayed uop takes the
index of the matching new entry, and a prediction that differs from the
locked windows ends the replay at that entry boundary. The replay end
writes the exit vtype and stack delta of the last replayed entry as the
next entry's start values. An entry that ends with the first half of a
straddling instruction is replayed only together with the entry after it,
so a replay never ends on a carry-out. Detection, replay and the FTQ side
are described in doc/uop_queue.rst.

6.10 Configuration
------------------

Disable bits exist for the L0 BTB, TAGE (bimodal only), the indirect
predictor, the RAS, the uop cache, the loop buffer, fusion (global and per
pair), the stack tracker and prefetch. A disabled uop cache stops lookups
and fills but keeps processing invalidations. A change takes effect at the
next FTQ-entry boundary. The registers are described in doc/registers.rst.

7 Ordering and flush
====================

The FTQ drives all flushes. When several arrive in one cycle, the priority
is trap-and-redirect, then resolution, then decode redirect, then the BP2
and BP1 overrides. The scope of each flush is given below.

===================  ===========================================================================
flush                scope
===================  ===========================================================================
back-end redirect    all front-end stages, the uop queue and the loop buffer, with the FTQ
                     entries younger than the redirecting instruction
decode redirect      the fetch stages and the FTQ entries younger than the redirecting
                     instruction. Older uops in decode, the sequencer and the queue stay.
BP1 or BP2 override  the FTQ entries after the overridden one, and the fetch-side items of
                     those entries
===================  ===========================================================================

The back end sends no resolution for a uop younger than a redirect it has
sent and retires all entries older than a trap before the trap. The FTQ
asserts both. Entries freed by a trap-and-redirect are not trained. Delivery
order, the outcome of requests that meet and the reset behaviour are given
in doc/interface.rst.

8 Errors
========

The error cases and the action taken for each are listed below.

=====================================================  ==========================================
condition                                              action
=====================================================  ==========================================
ITLB miss                                              one walk at a time, the window's fetch
                                                       waits
walker page or access fault, X clear, U mismatch,      fault uop at the first instruction of the
A clear                                                window, delivery stops until a redirect
leaf PPN beyond 48 physical bits, non-canonical        access or page fault uop
target
AXI RRESP error                                        line not installed, the waiting fetch gets
                                                       an access-fault uop
tag parity error in a read set                         that way invalidated, access handled as a
                                                       miss
data parity error on a hit                             line invalidated with its uop-cache ways,
                                                       then read again from the L2
illegal instruction                                    fault uop with the encoding as tval
fault or breakpoint on a fused uop                     fusion-suppress refetch from the back end
=====================================================  ==========================================

9 Budgets
=========

The budgets that the design is built to are given in the following table.
The targets measured at the ports are in doc/interface.rst, section Latency
and throughput.

=========================================  =======================================================
item                                       budget
=========================================  =======================================================
clock                                      2.5 ns at the ASAP7 slow corner, macro access about
                                           0.22 ns, 32-bit add about 1.1 ns
mispredict to rename                       5 cycles on a uop-cache hit and 9 on an I-cache hit,
                                           no spare stage on either path
predictor                                  three windows and up to three FTQ writes per cycle,
                                           training in cycles whose bank is not read
taken branch                               0 bubbles on an L0 hit, 1 on a main-BTB hit
uop-cache delivery                         three way reads and 8 uops per cycle
uop-cache tags                             flops of at most 52 K bits in four banks by set, one
                                           set read per bank per cycle, no check reads the tags
cells                                      whole block under 750,000 (``make synth``), tag store
                                           under 125,000, pack stage under 60,000, uop cache
                                           under 225,000 and uop queue under 100,000
                                           (``make synth-unit``)
legacy delivery                            six instructions decoded per cycle, four ROM or
                                           crack uops per cycle, three fused pairs per cycle
uop queue                                  8 uops in and 6 out per cycle
RTL                                        16,000 to 20,000 lines
CI                                         lint, test and elab within 10 minutes, and within 30
                                           with coverage, formal and mutants
=========================================  =======================================================

.. ============================================================================
.. verification.rst
.. Top-level testbench, reference model and test plan
.. ============================================================================

=======================
Fluela-IFU verification
=======================

1 Design
========

The top-level testbench (``tb_top``) drives every port of ``flu_top`` from
models of the blocks around it. Test programs are assembled from
dv/tests/cases/, run on the reference instruction-set simulator, and the
commit log of that run is the expected instruction stream. The back-end
model takes the uop groups at the rename port, matches every instruction
in order against the commit log, checks its uops against the
transaction-level reference model and answers with resolutions, retires
and redirects as a back end would. Expected values come only from the
commit log and the reference model, which were written from the
specification without reference to the RTL.

The testbench runs on the simulator, in four states with assertions on and
a random two-state start of the design, and also compiles under Verilator
5.052 with ``--timing --assert`` for line and branch coverage. Under
Verilator a run needs ``+verilator+error+limit+1000`` so that the first
reported error does not end the run before its summary.

The random stimulus (L2 latency, response order and readiness, walker
latency and readiness, rename readiness, resolve, vtype-return and retire
delays, and the wait of reset_traffic) is drawn from xorshift64* streams
that the testbench owns, seeded from ``+seed``. Each place that draws has
its own stream, so a draw does not depend on the order in which a
simulator runs the processes of one time step, and a seed gives the same
stimulus in the simulator and under Verilator.

2 Components
============

The testbench components are listed in the following table. All are in
dv/top/ except the reference model, which is in dv/model/.

====================  ==============================================================
component             function
====================  ==============================================================
tb_top                clock, reset, test selection by ``+test=NAME``, cycle
                      watchdog, reset rules of the ports, result checks
tb_backend            rename and back-end model: readiness, program-order match,
                      uop check, mispredict resolutions, vtype returns, retires,
                      trap-and-redirect transfers, delivery counts and latency
tb_l2                 AXI4 L2: random AR readiness and latency, completion out of
                      order across IDs, interleaved beats, runs of back-to-back
                      bursts, beats held by RREADY, error responses on chosen
                      lines, request checks
tb_walker             page-table walker: Sv39 and Sv48 walks over the testbench
                      memory, random latency, forced page and access faults
tb_inval              line-invalidate driver
tb_cfg                configuration register reads and writes
tb_events             totals of every event field, and of the uop-cache and
                      loop-buffer fields over the stretches that tb_top marks
tb_pkg                sparse memory, commit-log records, symbols, page-table
                      builder, settings, random streams
flu_ref_model         decode, RVC expansion, sequencer ROM, vector cracking,
                      vtype tracking, fusion and stack tracking
====================  ==============================================================

2.1 Back-end model
------------------

The back end takes a group whenever ``rename_ready_i`` was high, either in
every cycle or in a random share of cycles set by the test. The uops of an
instruction are collected up to the uop with ``last``. The first uop must
carry the PC of the next commit-log record, and the reference model's uops
for that encoding and vtype must match field by field. A fused uop must
stand for the next two records and match the fused form of the pair. A
sync uop is matched against the stack-tracker model.

After each instruction the next record decides what happens. A trap record
gives a ``RDR_TRAP`` redirect to the handler. An mret or sret gives
``RDR_XRET``, fence.i ``RDR_FENCE_I``, sfence.vma ``RDR_SFENCE_VMA`` with
the register values taken from the log, and a write of satp
``RDR_CSR_REFETCH`` with the new satp. A trap on either instruction of a
fused pair gives ``RDR_FUSE_SUPPRESS`` to the first of them instead. Each
redirect waits until every older FTQ entry has retired, naming the entry
just older than its own so that an entry holding only a carried first half
retires too, and until every queued vtype return has been sent. Otherwise, where the predicted next PC
(``pred_target`` with ``pred_taken``, else the next sequential instruction)
differs from the next record, a ``RES_MISPREDICT`` resolution is sent with
the uop's ``vstate`` and ``sp_delta``. Every vsetvl gets a ``RES_VTYPE``
return with the vtype from the log, 4 to 12 cycles later.

A fetch fault is expected with bits [47:0] of its PC extended as the
``pc`` field of doc/interface.rst states, by sign under translation and
by zero in Bare and M mode, so a fault at a PC outside that range carries
another PC than the log. The log shows a vtype write only when the value
changes, so every vsetvl, vsetvli and vsetivli updates the known state of
the model, and a vsetvl that keeps the value gets the last value in its
return. After a trap-and-redirect of any kind the model takes the vtype
as known.

Uops that transfer in the cycle of a redirect's transfer or earlier, and
later uops until then, are the old path and are dropped. The first uop
valid after the transfer must carry the redirect's target. The number of
cycles from the transfer to that uop is the redirect latency. An FTQ entry
is retired 4 to 16 cycles after a uop of a younger entry has been taken,
in order, and never before a resolution or vtype return that names it. A
retire names the youngest of the entries due at the head of the queue, so
entries due together retire in one transfer, as a wide back end retires
them. Stores in the commit log are written into the testbench memory
when their instruction is taken, so that code patched by a program is seen
by fills requested after the store.

A test can also steer the back end. Redirects of chosen kinds wait until
the test releases them. Stores into a chosen range wait until the test
writes them to memory. A refetch (``RDR_CSR_REFETCH``) can follow the
instruction at a chosen PC, and the first few instructions at chosen PCs
can be restarted once with ``RDR_REFETCH``, echoing the delta and vtype
retired before them, as a trap taken at them would. Such a restart can
also be sent as ``RDR_TRAP`` to the instruction itself, as an interrupt
whose handler the log does not hold. The first few
instructions at other chosen PCs can instead take ``RDR_TRAP`` to a handler
label of the program, as an interrupt would. The handler is straight code
up to its xret, so its records are read from the memory image and placed in
the expected stream ahead of the trapped instruction, and the xret returns
to that instruction. Such a trap can also wait for the one queued vtype
return to fall due, and both are then offered in the same cycle. A trap
of the log at a chosen PC can also go straight to the address that its
handler returns to, with the handler's records up to its xret dropped from
the expected stream, so that a trap-and-redirect can reach a target that
no trap vector can hold, such as one in the last parcel of a line. When a
test forces page or access faults in the walker, the back end takes a
fetch-fault uop where the log holds an instruction, checks it against the
model's fault uop and restarts the instruction with ``RDR_REFETCH``, as a
handler that fixed the page would. When a test disables the stack tracker
in mid-run, the next sync uop must carry the model's delta, and the model
follows the tracker off from there. The L2
model can hold back the bursts of one line, or only their last beats,
until the test releases them. It can also wait until a chosen number of
bursts is ready, or the oldest has waited a chosen number of cycles, and
then return them back to back with both beats of each in consecutive
cycles. A beat that RREADY holds back is driven again unchanged in the
next cycle.

A test can let due resolutions pass vtype returns that are not yet due, as
an out-of-order back end does, and hold the returns of the vsetvl at chosen
PCs for a swept number of further cycles. With the tag-life check on, the
back end keeps the tag of every uop taken at rename with an unknown vtype
and its FTQ entry until a retire reaches that entry or a trap-and-redirect
is sent, and a vsetvl must not carry a tag that is kept (doc/sequencer.rst,
section 3.3). When the first instruction after a trap-and-redirect straddles into its
entry, the next redirect also retires the entry before it, which holds
the first half.

A test can also let a queued mispredict be passed by a resolution of a
conditional branch on its wrong path, as an out-of-order back end resolves
a younger branch first. That resolution names the branch's fall-through
and does not end the discard of the old path, and the late mispredict then
restarts fetch from its own uop. With the entry-order check on, the FTQ
entry of each instruction between two back-end redirects must be the entry
of the instruction before it, unless that instruction carried
``entry_end``, or the next entry, or the one after that when the
instruction straddles (offset -1) out of an entry that holds only its first
half.

A test can set ``single_step`` in the trap-and-redirects that the back end
sends, on every redirect or drawn for each from a random stream of its
own, and can keep the first redirect after a reset clear. While the last
redirect that transferred set it, a fused uop at rename is an error.

A test can hold every item of the resolve port, resolutions and vtype
returns alike, until it releases them (``hold_resolutions``). It can also
send the trap of each fault uop a fixed number of cycles after the uop
(``fault_trap_delay``). A fault uop ends its path, so no uop may reach
rename between it and the transfer of the trap. With
``check_wrong_path_faults`` set, the same holds for a fault uop on the
wrong path up to the transfer of the mispredict or redirect, and a uop
taken in the cycle of that transfer counts as flushed. flu_top asserts
this rule for every fault uop at its rename port (``NoUopAfterFault_A``
and ``FaultLastAtRename_A``), so every top-level test checks it. With the kept-return check
on (``check_kept_return``), a mispredict that echoes an unknown vtype under
a tag whose return has already transferred must restart with that vtype
known, and no uop up to the next vsetvl may carry the tag unknown. Every
measured restart is recorded with its kind (``latency_trap``), so that the
latencies of mispredicts and trap-and-redirects are bounded and reported
apart.

In every test the back end also checks the order of all uops transferred
to rename, on the wrong path as well. The uops of an instruction come back
to back with the same ``pc``, ``ftq`` and ``crack_cnt``, with ``crack_idx``
counting from 0 modulo 32, and with ``last`` on the final uop only. A sync
uop has ``crack_idx`` 0, ``crack_cnt`` 1, ``last`` set, ``sp_delta`` 0 and
neither ``entry_end`` nor ``pred_taken``, comes only between two
instructions, and is followed at once by the first uop of the instruction
at its ``pc``, ``ftq`` and ``offset`` (doc/interface.rst, sections 4.2 and
4.6). A back-end redirect or mispredict transfer starts the order afresh.
The uop match above takes a sync uop wherever it falls inside the
instruction that follows it, so only this check places it.

2.2 Memory and page tables
--------------------------

The memory image is loaded into a sparse memory shared by the L2 and the
walker. The L2 copies the two beats of a burst when it accepts the
request, so a burst requested before a store to its line returns the old
bytes. Page tables are either part of a program, at fixed addresses, so
that the reference simulator and the walker read the same tables, or built
by the testbench with ``tb_page_tables``. A store is written at the address
in the commit log, which is the virtual address under translation, so a
program that rewrites its page tables maps them at their physical address.

3 Reference simulator and programs
==================================

The programs are built with riscv64-unknown-elf-gcc (GCC 14) for
``-march=rv64gcv`` and run on Spike, from the PyPI package ``spike``
(0.0.5.dev20), with ``--log-commits``. Spike prints each instruction with
its privilege, PC and encoding, every register and CSR write (vtype and
satp included), every store and every exception with its cause and tval,
which is all the back-end model needs, so QEMU is not used. Spike needs
the device-tree compiler (Debian package ``device-tree-compiler``) at run
time.

Programs canonbare and axistraddle run on Spike with a second memory
region of 4 KiB, at 0xFFFF_FFFF_F000 and at 0x4000_0000, which
dv/tests/programs.mk sets for these programs alone.

dv/tests/iss_trace.py turns the Spike log into one record per instruction,
ending at the program's store to ``tohost``, and the ELF file into a memory
image. dv/tests/programs.mk builds the programs into ``$(BUILD)/programs``
with the target ``programs``. The programs are listed below.

============  ================================================================
program       content
============  ================================================================
hotloop       11,000 iterations of a 12-instruction loop that starts at byte
              20 of a window, so that 20,000 cycles from the 500th iteration
              remain at 6 slots per cycle
straight      640 mixed 16-bit and 32-bit ALU instructions, run three times
latency       branches on a xorshift sequence to a window start and to a
              32-bit instruction in the last parcel of a window
taken         a loop of nine taken jumps, one per 32-byte window
straddle      Sv39 in S mode, a 32-bit instruction across a window and one
              across the end of the only mapped page
illegal       illegal 16-bit and 32-bit encodings and reserved 48-bit and
              longer lengths
system        every CSR access form, ecall, ebreak, c.ebreak, fence,
              fence.i, sfence.vma, mret, sret and a trapping wfi
vector        vsetvli, vsetivli, vsetvl, masked and unmasked arithmetic,
              widening, compare, reduction, slide, gather, unit-stride,
              whole-register accesses and moves under LMUL 1/2 to 8
ras           ten nested calls whose deepest branch flips in the last pass
fencei        an instruction patched by a store and fetched after fence.i
asid          one virtual page mapped to different code under ASID 1 and 2
ctxwalk       an ecall at the end of the only page that ASID 1 maps, so that
              fetch walks the next page under ASID 1, and an mret into that
              page under ASID 2, which maps it
fusesp        the seven fusion pairs, ``lui 0x80000`` with ``addi -1``, a branch
              into the second instruction of a pair, a pair across a window
              end, faulting loads in pairs, frames with sp loads, stores,
              ``addi sp`` and other sp reads, fused sp accesses and two
              adjustments of -2000 that overflow the delta
smc           32 patches of one instruction in its own line, each followed by
              a CSR write after which the back end refetches
smcfence      as smc with fence.i in place of the CSR write
axierr        calls into two lines that the testbench answers with SLVERR,
              one at a 32-bit instruction in the second line, three times
sv48          code under Sv48 at 0x7F00_0000_0000, seven passes over aliased
              pages, each flushed by sfence.vma before a jump to the next page
sfremap       Sv39 in S mode, eight passes that call one virtual page, point
              its leaf at the other of two code pages and flush with each of
              the four sfence.vma operand forms in turn
trapsp        a vsetvli to LMUL 2, then eight passes over a 32-byte frame
              with a vector add, entered with a delta of -16, and a frame
              whose second adjustment of -2000 overflows the delta, and a
              straight handler at ``trap_vector`` that moves sp, runs a
              vector move and returns with mret
romtgt        300 iterations of 21 branches on a xorshift sequence, eight
              with ordinary targets in windows without a CSR access and 13
              whose taken target, fall-through or both start with a CSR
              access (one straddling two windows), an ecall into
              ``trap_vector`` and a CSR access at ``trap_site``
hotf20        17,000 iterations of a 12-instruction loop with four fusion
              pairs in its middle window, head at byte 20
hotf24        as hotf20 with the head at byte 24
hotf28        as hotf20 with the head at byte 28
hotw24        11,000 iterations of a 14-instruction loop at byte 24 with one
              fusion pair and a middle window of ten uops
ucwide        4,200 iterations of a loop of three windows of 12 mixed-length
              instructions
uccold        12,000 iterations of a 16-instruction loop filling the two
              windows of one line
ucstraddle    a window that ends with the first half of an addi followed by a
              window with a CSR read, then a loop whose head is a 32-bit
              instruction in the last parcel
uccarry       32 patches of the first half of an instruction that straddles
              two lines, each followed by a CSR write and four passes over the
              two windows
ucstale       24 patches of one instruction behind 256 nops and two one-jump
              entries, each pass run three times
ucrace        36 passes over one window: from a miss buffer, from the I-cache,
              then patched, each after a CSR write
ucchk         32 rounds of three passes over a window after a CSR refetch
              that changes nothing and three after a CSR refetch that
              targets the window after patching it
ucasid        as asid with a 5-instruction loop at the aliased address, 60
              iterations under ASID 1 and 30 under ASID 2, eight runs
ucevict       32 patches of an instruction called three times, twice more
              after a CSR refetch that changes nothing, and once after two
              rounds of calls into eight other lines of its I-cache set
ucfencei      24 patches of an instruction behind a fence.i in the same line
ucvtype       a vsetvli to LMUL 4 followed by a branch taken on every fourth
              pass, a vsetvli to LMUL 1, and a window reached under both;
              the not-taken pass runs into the next window, so that its
              entry ends not taken and the history tells the passes apart
ucalias       calls into two windows at 0x8000_4000 and 0x8100_C000, which
              share the main BTB row and folded tag, the first with a taken
              branch
uctrim        3,000 passes of a random branch into a window whose branch
              repeats the outcome, with an sp adjustment after it
lbexit        200 runs of two six-iteration loops left at a branch in the
              middle of the body: a compressed body with a straddling addi and
              an sp adjustment, and a body with vsetvli to LMUL 2 and 1
lbcall        150 runs of a loop with a call, 8 to 15 iterations chosen at
              random
lbfence       30 patches of an instruction in a 20-iteration loop, each
              followed by fence.i in the loop's line
vtags         three passes over one window that holds a 32-bit addi at
              ``tag_site``, five compressed addi and four vsetvl
vfma          the twelve masked floating-point multiply-adds, .vv and .vf,
              at LMUL 1 and 8, the widening ones at LMUL 1/2 to 4, and two
              unmasked ones
hoto0 to      as hotloop with the head at byte 0, 4, 8, 12 or 16, from
hoto16        ``hotloop.h``
ucparity      24 patches of an instruction in a window called four times a
              pass, each followed by a CSR write and a call of a CSR read in
              the same window
ucvret        40 passes that call a 16-iteration vector loop after a vsetvli
              to LMUL 1, after vsetvl to LMUL 1 and 4, and after a vsetvl to
              LMUL 8 followed by a vsetvli to LMUL 2 in the same entry
ucjump        40 passes over a window with a direct jump, called once, twice
              after a CSR write, and once after a call of a window that
              aliases it in the main BTB and a second CSR write
canon48       Sv48 in S mode, four runs of 16 instructions that end at the
              last byte below 2^47, with the root entry of 2^47 mapped as a
              512 GiB leaf
canonbare     M mode, four runs of 16 instructions that end at the last byte
              below 2^48
vtrap         32 passes over a window that starts with a vsetvl to LMUL 1 to
              8 and a 16-bit addi at ``trap_site``, and a straight handler
              at ``trap_vector``
vsetloop      a loop of twelve vsetvl that keep the vtype, each followed by a
              vector add, and a loop of twelve that change LMUL between 1
              and 2
vsetafter     the passes of vtrap without the handler, then the first loop
              of vsetloop
vrestore      64 passes of a vsetvl to LMUL 1 to 8, a branch on a xorshift
              bit and two vector instructions
spoff         a frame of 48 bytes around 800 compressed instructions that do
              not use sp
axistraddle   three passes of a jump to a 32-bit instruction at 0x3FFF_FFFE
              and of straight code up to a 32-bit instruction at
              0x4000_0FFE, both outside the reference simulator's memory
              in one half
priv          twelve passes over a routine of a four-pass loop of straight
              code, CSR accesses (levels U, S, H and M, dcsr, read-only
              addresses written and read), sfence.vma, wfi and mret, called
              in M, S and U mode, sret in U mode, and a handler that skips
              every trapped instruction
lbmany        1,500 iterations of a loop of 59 uops in 20 entries, each of
              two additions and a taken jump, two entries to a window
ucvloop       300 passes of a strip-mined vector loop at e32 over two
              windows, then 300 of a widening loop that sets e16 m1 and
              e32 m2 in every strip
uccref        6,000 iterations of a loop of three whole windows, entered cold
ucalt         8,000 iterations of a loop whose branch at parcel 6 of its first
              window is taken in every second pass
ucvtag        96 passes of a vsetvl to LMUL 2 or 4, a call of a window with a
              random branch and a vector add, and eight younger vsetvl to
              LMUL 1, each followed by a vector add
ucfitgt       40 patches of the first instruction of a window called six
              times a pass, each followed by fence.i in the last word of the
              window before it
ucsftgt       Sv39 in S mode, 40 passes that call a page three times, point
              its leaf at the other of two code pages and run sfence.vma in
              the last word of the page below, which falls through into it
strloop       Sv39 in S mode, 16 passes of six iterations over a window whose
              last instruction straddles, then of straight code up to a fetch
              page fault on a 32-bit instruction in the last parcel of the
              only mapped page
ucbank        4,500 iterations of a loop of four windows 128 bytes apart,
              each of seven instructions and a jump to the next, so that
              every window has the same set bits [1:0]
uclong        12,500 iterations of a loop of two windows whose branch at
              parcel 7 of the second window is not taken in the first 63
              passes, which run that window to parcel 15, and taken later;
              the taken entry holds a fused lui pair, an add and the branch
ucflip        32 phases of 32 passes of a branch on a xorshift bit into a
              window whose branch at parcel 7 is taken in the first 16
              passes of a phase and not taken in the last 16, and a fence.i
              after each phase
ucoverlap     400 passes over a window entered in turn at parcel 0, where the
              upper half of a straddling addi decodes as c.addi, and by that
              addi from the window before, which starts with a CSR read
ucltgt        400 iterations of a branch on a xorshift bit to ``long_target``,
              a window of six addi and two vector adds at LMUL 8 (22 uops)
hoth2         3,000 iterations of 32 addi and the loop branch from byte 2 of a
              line, so that every window ends with the first half of an addi
hots50        11,000 iterations of 16 addi and the loop branch from byte 50 of
              a line, so that every window ends with the first half of an
              instruction
hotr1 to      random ALU loops of 14, 27, 32, 40, 20, 12, 24 and 36
hotr8         instructions, each with a 16-bit share of 0 or 0.3 and its head
              at a random 2-byte offset of a line (odd parcels for the share
              of 0), run for about 150,000 instructions
lbcarry       2,000 iterations of a 44-instruction loop from 0x80000406 whose
              windows 0x80000400 to 0x80000460 each end with a 32-bit
              instruction in parcel 15, with the loop branch at 0x80000490
lbvset        eight passes over sixteen copies of a loop whose head is at
              parcel 7 of a window, with a 32-bit instruction in parcels 14
              and 15 and the loop branch alone at parcel 0 of the next window,
              taken six times and then not, each followed by a vsetvl and
              vector loads
ftqt1 to      1,000 passes of a jump to a loop head at parcel 1 to 7 of window
ftqt7         0x80000060, whose branch at parcels 13 and 14 is taken 1 to 4
              times on a xorshift draw, followed by a mul across the line end
              in parcel 15
ftqalias      Sv39 in S mode, one virtual page mapped to two code pages under
              ASID 1 and 2: loop branches at parcels 13 and 14 of two windows
              under one ASID, an addi and a branch that is not taken at the
              same places under the other, each followed by a mul in parcel 15
strinv        60 passes of a jump from 0x80000000 to a mul at 0x8000053e
              across the line end, four addi and a jump back
vtag8         four passes over a window of seven addi and a vsetvl, a window
              of eight vsetvl and a ninth vsetvl with a vector add, all of one
              vtype
faultstop     eight passes over an illegal 32-bit word and a vwadd.vv at LMUL
              8, which has no legal crack, each followed by straight code
faultend      24 passes over a window of seven addi and an illegal 32-bit
              word in parcels 14 and 15, and a window of seven addi and the
              loop branch after it (``next_window``), all 32-bit
faultflush    12 passes over 16 sites, each with two calls whose returns
              skip the code behind them: ten windows of nops and four zero
              halfwords behind the first, four zero halfwords and a chain of
              four jumps behind the second, with the site's start and the
              code between the two calls varied
vsetimm       eight passes of a vsetivli with the reserved bit 8 of zimm set,
              a vector add at ``vadd_site`` under the vill that it sets, a
              vsetvli and a second vector add
fuseoff       160 passes of a loop of two lui and addi pairs and two slli and
              srli pairs, run 3 to 6 times on a xorshift draw
ucvkeep       240 passes of a vsetvl at ``vset_site`` and a four-instruction
              scalar loop run 2 to 9 times on a xorshift draw, then
              ``loop_exit``
syncrom       40 passes of an sp adjustment of -32, a CSR read and a write of
              sp to mscratch
linewalk      four passes over 512 pairs of a 32-bit and a 16-bit addi, which
              fill 48 lines
jalend        512 passes over 1 to 8 lines of straight code and a jal at
              ``jal_site`` to a mul at parcel 15 of the first window of
              another line
jalcold       eight blocks of straight code up to a mul at parcel 15 of the
              first window of their line or, across the line end, of the
              second, each called three times from its start and then once at
              the mul
branchy       400 iterations of a loop of mixed-length code with 24 branches
              on xorshift bits, ``trap_site`` at its end and a straight
              handler at ``irq_handler``
sweep         300 iterations of a branch on a xorshift bit, 64 addi and the
              loop branch, and a straight handler at ``irq_handler``
jalsweep      as jalend without the straight code, so that the jal at
              ``jal_site`` runs in back-to-back passes
seqtgt        300 iterations of six branches on a xorshift sequence whose
              taken target and fall-through both start with a vector
              arithmetic instruction, at LMUL 1 and 2, then 40 passes over
              illegal vector cracks and system instructions that the
              privilege rules make illegal, in M mode and in U mode, each
              skipped by ``trap_vector``
ftqroom       1,000 iterations of a loop whose branch, at parcel 0 of a
              window, returns 0 to 2 times on a xorshift draw to a c.addi in
              the last parcel of the window before
falsehit      29 passes over seven addi, a c.nop and a taken c.j at parcel 15
              of a window, followed by the second half of an addi, then a
              store of the addi's first half over the c.j, a CSR write and 31
              passes over the new code
falseasid     Sv39 in S mode, one virtual page mapped to two code pages under
              ASID 1 and 2, eight runs of 40 passes over seven addi, a c.nop
              and a taken c.j at parcel 15 under one ASID, and the same with
              a 32-bit addi across the window end in place of the c.j under
              the other
lbwrap        9,000 iterations of a 15-instruction loop from 0x80000438 over
              three windows, the middle one ending with the first half of
              the addi at 0x8000045e, with the loop branch at 0x8000046e
lbh25, lbh33  loops of 25, 33 and 40 32-bit instructions (additions, the
and lbh40     counter and the loop branch) from 0x80000402, so that every
              window ends with the first half of an instruction, run 5,600,
              4,400 and 3,800 times, from ``lbhalf.h``
uctail        400 passes of a branch on a xorshift bit to a loop head at
              parcel 1 of window 0x80000060, whose branch at parcels 13 and 14
              is taken three times, followed by a mul across the line end in
              parcel 15
shape1 to     random-shape loops written by dv/tests/shape_gen.py: 12, 14, 10
shape4        and 16 blocks, run for 120, 110, 140 and 90 passes. Each block
              is a loop run 1 to 4 times whose head, skip branch and closing
              branch sit at drawn parcels, most branches ending at parcel 13
              or 14 ahead of an instruction in parcel 15, and some blocks hold
              a run of 32-bit instructions that straddles every window end.
              The directions come from a multiplicative generator, every third
              block head is a ``trap_site_N`` and ``irq_handler`` is a
              straight handler
shapef1 to    as shape1, 10, 12 and 9 blocks for 40, 36 and 44 passes, with an
shapef3       illegal 16-bit or 32-bit word at a drawn parcel in about 60 % of
              the blocks
shapef4       as shape1, 32 blocks for 12 passes, each with an illegal word at
              parcel (block mod 16), 32 bits in the first 16 blocks and 16
              bits in the others
shapew1,      as shape1, 12 and 14 blocks for 100 and 90 passes, each block
shapew2       with a site of 4 to 8 bytes at a window end that has two
              layouts, which move a branch or replace it by other
              instructions; every pass writes a drawn layout into each site
              and runs fence.i
shapew3       as shapew1, 12 blocks for 100 passes, with layouts that stay
              inside their window
shapea1       Sv39 in S mode, one virtual page mapped to two code pages under
              ASID 1 and 2, each holding 10 random-shape blocks run for 6
              passes, the two entered in turn, 16 times in all
shapet1,      as shape1, 12 and 16 blocks for 110 and 90 passes, with every
shapet2       branch ending at parcel 14 and every loop head and skip target a
              32-bit instruction in parcel 15
uctailx       400 passes of a jump to a loop head at parcel 1 of window
              0x80000060, whose branch at parcels 13 and 14 is taken twice,
              followed by a mul across the line end in parcel 15
pairtaken     Sv39 in S mode, one virtual page mapped to two code pages under
              ASID 1 and 2, entered in turn 96 times for six passes of a loop:
              under ASID 1 a loop with a 32-bit addi across the window end at
              0x4000021e, entered at that addi, and under ASID 2 a loop with a
              taken c.j at 0x4000021e to the 32-byte aligned 0x40000300,
              entered at its head
pairjump      as pairtaken, with the loop of ASID 1 entered at its head and
              that of ASID 2 at its c.j
hotl1 to      hot loops written by dv/tests/long_gen.py from blocks of 12 to
hotl6         20 instructions with 16-bit ones, each block but the last
              ending with a taken jump or forward branch to the next, which
              starts at a drawn parcel of a later line: 73 and 200 uops
              (hotl1, hotl2), 59 uops with a CSR read (hotl3), 61 uops with
              ``addi sp, sp, -16`` (hotl4), 57 uops with a vsetvl and a
              vector add (hotl5), and 206 uops around an inner loop of 16
              instructions run 8 times (hotl6), each run for about 29,000
              cycles at six uops per cycle
spcsr         100 passes of ``addi sp, sp, -32``, a jump to ``csrw mscratch,
              sp`` at the start of the next line (``csr_site``) and ``addi sp,
              sp, 32``, all 32-bit
syncjmp       24 passes of ``addi sp, sp, -32`` and a jump to ``csrw mscratch,
              sp`` at the start of the next line, followed by ``addi sp, sp,
              32`` and a read of sp
syncsp        three passes over a site for every CSR access of sp, every
              vector access from sp and an ecall whose handler starts with
              ``csrrw sp, mscratch, sp``, each reached in a straight run or by
              a jump or taken branch to a line start or to a later parcel,
              with a delta of -32 and without, then a load behind an
              adjustment at ``trap_site`` and a vector loop from sp;
              sfence.vma of sp at the same kinds of site once at the end
syncrnd       four passes over 160 random sites, each an adjustment by a drawn
              frame and one of 18 instructions that name sp (CSR and vector
              accesses, an ecall, single uops that read sp) at a drawn parcel,
              reached in a drawn way, with branch directions drawn at run time
lbl105,       hot loops of 105 and 90 32-bit instructions in eight and seven
lbl90         blocks of 12 to 15 from ``lblong.h``, each block at a drawn
              offset of a line of its own and ending with a jump to the next,
              run 1,900 and 2,200 times
lbrom, lbsp   hot loops of four blocks of 13 instructions from ``lblong.h``
              whose second block starts with ``csrr t0, mscratch`` or ``addi
              sp, sp, -8``, run 4,000 times
rrun1 to      loops of 24, 28 and 20 blocks written by
rrun3         dv/tests/restart_gen.py, run 150, 130 and 180 times. Each block
              branches on a drawn bit to a path in a line of its own or falls
              through, both paths end with a jump to the next block, whose
              head also sits in a line of its own, and heads and paths start
              at drawn parcels, some with a 32-bit instruction in parcel 15.
              Some heads are ``trap_site_N`` labels and ``irq_handler`` is a
              straight handler
beatcold      63 passes of a loop of 32-bit instructions at 0x80000126, left
              when five bits of a xorshift state are zero, whose exit
              straddles a window end and jumps back to the start, with 1 KiB
              of lines behind it that fetch reads ahead
beatrun       31 passes of a 13-instruction loop at 0x80000126 run 32 times
              each, whose exit jumps back to the start
stepmix       96 passes of a 12-instruction loop with two fusion pairs run
              24 times, four branches on a xorshift state and an ecall on
              every second pass, which the handler skips
stepclr       7,000 passes of a loop of 24 32-bit instructions at
              0x80000400 in three windows, with four fusion pairs (lui and
              addi twice, slli and srli, slli and add), closed by a bnez
              taken on every pass but the last
strevict      200 passes through seven lines of I-cache set 0 from 0x80003000
              to 0x80009000 that take in turn a fence.i at 0x80001ffa and an
              ecall at 0x80001f08 whose handler returns to the jal at
              0x80001ffe, which straddles into line 0x80002000 of set 0.
              Behind the ecall, on the wrong path only, nine addi and a jump
              lead into 0x8000b000, a ninth line of set 0
strfence      strevict with the ecall replaced by a branch to 0x80001ffe on a
              xorshift bit, whose fall-through runs through the ninth line
ucmiss        2,400 passes of a loop of four windows at 0x80000400: six
              addi with a lui and addi pair, seven addi with two c.addi up to
              the last parcel, eight addi, and seven addi with the loop branch
============  ================================================================

dv/tests/iss_trace.py also takes load and store access and misalignment
traps, which fusesp raises on the second instruction of a fused pair. The
log gives no privilege for a trap, so the script follows the privilege
across traps (into M mode, with MPP set to the privilege left) and xrets
(MPP or SPP of the last logged mstatus), and stops when a committed
instruction runs at another privilege than the one followed.

4 Reference model
=================

The model (package ``flu_ref_model_pkg``) gives, for an encoding, its PC
and the vtype in force, the uops that must reach rename. It decodes as the
decode table of doc/uop.rst states, expands compressed encodings, builds
the fault uops of illegal encodings and fetch faults, replaces serializing
instructions by their ROM sequences and cracks vector instructions by the
groups, element parts, four-source rule, masked floating-point
multiply-add, reductions, permutations and whole-register rules of
doc/sequencer.rst. It computes the vtype that vsetvli and vsetivli set,
including the illegal cases.

Fusion and the stack-pointer tracker are modelled behind switches
(``+fusion=1``, ``+sp_tracker=1``). With a switch off, the tests write the
matching disable bit and the back end refuses fused uops or a nonzero
``sp_delta``. Where the specification leaves a detail open, the model
makes the following choices.

* A fused uop has the class, operation and immediate of the fusion table,
  the shared destination, the lengths of both instructions and no other
  check.
* A sync uop is expected only when the delta is not zero. An adjustment
  that would overflow the delta is absorbed after its sync uop.
* The ``OP_DRAIN`` uop of a ROM sequence has ``imm`` = 0 and the
  ``OP_FENCE`` uop ``imm`` = 0x0FF.

With ``priv_checks_on`` set, the model applies the static rules of the
privileged architecture at the privilege of the last trap-and-redirect
transfer, and an encoding that they forbid becomes the illegal-instruction
fault uop with the encoding in ``imm``. The rules are that CSR address bits
[9:8] give the lowest privilege that may access the CSR, that a CSR with
bits [11:10] = 3 is read-only and is written by csrrw and csrrwi always and
by the other forms when rs1 or uimm is not zero, that mret needs M mode, and
that sret, sfence.vma and wfi need S or M mode. The back end then requires
an illegal-instruction trap in the log with the encoding in tval, and the
log's privilege must equal the port's for every instruction. Checks that
need machine state (TVM, TSR, TW, counter enables, debug CSRs) stay with
the back end. Only the priv_checks tests set the switch, because no other
program holds an encoding that these rules forbid.

With the stack tracker on, the ``sp_delta`` of every uop must equal the
model's delta after its instruction. A fused uop is tracked as one uop with
the immediate of the fusion table, so a fused indexed load from sp is
rebased and a fused shift-add of sp is preceded by a sync uop.
Every top-level run first checks the model against the commit log (no
committed encoding may decode as illegal, and no illegal-instruction trap
may decode as a legal non-system, non-vector encoding) and against the
count table of doc/sequencer.rst, section Counts, and checks the walker
model on Sv39 and Sv48 tables built by the testbench with 4 KiB, 2 MiB,
1 GiB and 512 GiB leaves, a misaligned superpage, an unmapped page and a
root outside memory.

5 Test plan
===========

5.1 Top-level tests
-------------------

Each test is a run of ``tb_top`` with ``+test=NAME`` and the program named
below, on a fixed seed. The make target ``top-tests`` (dv/top/top.mk) builds
the programs and runs every test, and passes only when each run exits with
status 0 and prints the pass line. A test prints ``TEST PASSED`` only when the whole
program has been matched at rename, every check has held and no error was
reported. A watchdog ends it after 20,000 cycles without a delivered
instruction, or after 20,000 cycles plus 20 per program instruction.
Targets are those of doc/interface.rst, section Latency and throughput.

============================  ============  ==============================================  ===============================
test                          program       checks                                          cover points
============================  ============  ==============================================  ===============================
straight_ipc                  straight      program order and uops; uop cache and loop      second pass from the I-cache
                                            buffer off; 4.5 or more instructions per
                                            cycle over the second pass
mispredict_latency            latency       first correct-path uop within 9 cycles of the   at least 4 warm redirects;
                                            resolution for every warm mispredict to the     straddling first instruction
                                            two marked targets, uop cache off
mispredict_latency_uop_cache  latency       first correct-path uop within 5 cycles of the   at least 4 redirects after 32
                                            resolution for every warm mispredict to the     iterations
                                            window-start target, uop cache on
hot_loop                      hotloop       5.6 or more of 6 rename slots filled per        loop head at byte 20, three
                                            cycle over 20,000 cycles from the 500th         windows per iteration
                                            iteration, loop buffer off
taken_l0                      taken         at most 1.0 cycle per taken jump over           L0 BTB hits
                                            iterations 11 to 61 of a program started
                                            after BP_READY (no bubble)
taken_main_btb                taken         as taken_l0 with the L0 BTB off, at most 2.0    main BTB hits
                                            cycles per taken jump (one bubble)
straddle_fault                straddle      offset -1 of a window straddle; fetch page      fault uop with TVAL_NEXT_PAGE
                                            fault uop at the page straddle, epc at its
                                            start, tval at the next page
illegal                       illegal       fault uop with the encoding for each illegal    16-bit, 32-bit, 48-bit and
                                            form, reserved long lengths taken as 32 bits    longer codes
system_rom                    system        ROM sequence of every serializing               CSR forms, ecall, ebreak,
                                            instruction; trap, xret, fence.i and            mret, sret, wfi, fence.i,
                                            sfence.vma redirects                            sfence.vma with operands
vector_crack                  vector        crack of every vector form against the model;   vsetvl return, LMUL 1 to 8,
                                            vtype state on every uop                        fractional LMUL
backpressure                  latency       program order with rename ready in 40 % of      group held while ready is low
                                            cycles, random L2 and walker timing
reset_traffic                 latency       reset with a burst or walk in flight, no        redirect and invalidation in
                                            ready while in reset, clean rerun               the first cycle after reset
ras_repair                    ras           no return mispredict after the mispredict of    repair ten calls deep
                                            the deepest branch, program started after the
                                            predictor's sweep so that the returns are
                                            trained
fence_i_fill                  fencei        patched instruction executed after fence.i,     fence.i with a burst in flight
                                            L2 latency 60 to 120 cycles; the first fence.i
                                            is held until the burst of the patched line,
                                            held in the L2, is outstanding
asid_switch                   asid          the code of the current ASID at an aliased      five ASID switches without
                                            address after each switch                       sfence.vma
walk_other_asid               ctxwalk       walk latency 300 cycles; no fault uop at the    restart under a new ASID while
                                            page that ASID 2 maps; every record delivered   a walk of its page under the
                                                                                            old ASID is in flight
fusion_sp                     fusesp        fused uops and syncs against the model, every   each of the seven pairs fused,
                                            uop's ``sp_delta``, fusion and tracker on,      the 33-bit lui pair, split and
                                            no request outside memory                       straddling pairs, overflow
sp_adjust_trap                fusesp        as fusion_sp with six adjustments restarted     restart after a sync uop
                                            by ``RDR_REFETCH``; each applies once
inval_fetch                   smc           patched code after the refetch; the line is     invalidation 0 to 23 cycles
                                            written and invalidated 0 to 23 cycles after    after the store, the line
                                            the store reaches rename, the refetch waits     fetched ahead from the I-cache
                                            for the invalidation
inval_fill                    smc           as inval_fetch with the line invalidated and    invalidation before, between
                                            refetched ahead while its burst of old bytes    and after the two beats
                                            is held, then invalidated 0 to 7 cycles after
                                            the burst is released
inval_retry                   smc           the correct-path fetch waits on a held burst    a second request of the line
                                            of old bytes that the invalidation kills; it    after every kill
                                            requests the line again and gets the new code
fence_i_line                  smcfence      fence.i sent while a burst of the old bytes of  fence.i with the burst of its
                                            the patched line is held; new code after it     own line outstanding
axi_error                     axierr        access-fault uop at the called instruction of   SLVERR on both beats, fault at
                                            an SLVERR line, trap to the handler per the     a 32-bit instruction, prefetch
                                            trace, three times                              of an error line
parity                        straight      a data bit and a tag bit flipped in every way   data and tag parity events
                                            of two sets after the first pass; the second
                                            pass matches the trace, both events counted
sfence_walk                   sv48          program under Sv48; each sfence.vma redirect    sfence.vma during a walk
                                            is held until a walk is outstanding
reset_walk                    sv48          reset while a walk and a burst are both in      walk and burst outstanding at
                                            flight (the refill of the invalidated code      reset; redirect in the first
                                            line is held, walker latency 60 to 100          cycle after reset
                                            cycles), then the program from its start; the
                                            first redirect transfers at the third edge
                                            after the reset rises; no walk response or R
                                            beat without a request since the reset, no
                                            request before the first redirect
trap_sp_adjust                trapsp        ``RDR_TRAP`` to the program's handler at six    trap at a nonzero delta; trap
                                            unretired adjustments, echoing the delta and    after a sync uop
                                            vtype retired before them; the handler's uops
                                            and delta, and after its xret the adjustment
                                            applied once, against the model
sfence_remap                  sfremap       the new code at the remapped page after each    old code fetched ahead behind
                                            sfence.vma, never the old; each flush is held   the held sfence.vma; all four
                                            40 cycles so that fetch runs ahead              operand forms
vsetvl_tags                   vtags         eight ``RDR_REFETCH`` at ``tag_site`` before    vsetvl of the restarted entry
                                            it retires, all into one FTQ entry; each is     queued at every restart
                                            held until a vsetvl of that entry waits at the
                                            rename port; the whole program delivered
masked_fma                    vfma          crack of every masked floating-point            each masked form at LMUL 1
                                            multiply-add against the model, five uops per   and 8, widening at 1/2 to 4
                                            part; the model's counts against the table
                                            of doc/sequencer.rst
<program>_fused               each          the program of that name (straight, latency,    syncs and fused ``la`` in
                                            hotloop, taken, straddle, illegal, system,      every program
                                            vector, ras, fencei, asid) with the reset
                                            configuration, fusion and tracker on
hot_fuse_20                   hotf20        5.6 or more of 6 rename slots filled per cycle  four fusion pairs, loop head at
                                            over 20,000 cycles from the 500th iteration,    byte 20
                                            fusion on, loop buffer off; 90 % of the
                                            measured uops from the uop cache
hot_fuse_24                   hotf24        as hot_fuse_20                                  loop head at byte 24
hot_fuse_28                   hotf28        as hot_fuse_20                                  loop head at byte 28
hot_wide_24                   hotw24        as hot_fuse_20                                  a middle window of two ways
uc_two_ways                   ucwide        as hot_fuse_20 with fusion off                  12-uop windows in two ways of
                                                                                            distinct banks
latency_uc_straddle           latency       first correct-path uop within 5 cycles of the   target in the last parcel
                                            resolution for every warm mispredict to the
                                            straddling target that the uop cache serves;
                                            half of them served by the uop cache; those
                                            that the legacy path serves are reported
uc_trim_bp2                   uctrim        fusion and tracker on; every uop's sp_delta;    uops after a taken branch found
                                            50 BP2 overrides and 50 predicted-taken         by BP2
                                            branches from the uop cache
uc_stale_hint                 ucstale       rename held low from the refetch for 100        look-ahead hit made stale;
                                            cycles, then the patch written and its line     failed entry third of three
                                            invalidated 0 to 7 cycles before rename is      short entries
                                            released; the new code at rename; the first
                                            hop from the uop cache in 24 passes
uc_vtype_exit                 ucvtype       20 predicted-taken branches and 20 shared       shortened hit after a vsetvli;
                                            windows delivered by the uop cache              entry vtype compare
uc_cold_loop                  uccold        iterations 20 to 120 take every uop once from   cold loop; commit near a
                                            the uop cache; 40 invalidations of the line     delivery of the same window
                                            600 cycles apart, after 30 of which the loop
                                            hits again
uc_straddle_switch            ucstraddle    100 first windows and 100 straddling loop       carried first half at a hit-to-
                                            heads from the uop cache, 200 path switches     miss switch
uc_carried_patch              uccarry       as inval_fetch with the uop cache on; 32        carried line invalidated under
                                            deliveries of the first window from the uop     a cached way
                                            cache
uc_btb_alias                  ucalias       20 decode redirects and 20 aliased windows      false main-BTB hit on a cached
                                            from the uop cache                              window
uc_inval_race                 ucrace        the window's line invalidated 2 to 13 cycles    every offset from 2 to 13
                                            after the refetch that fetches it from the      cycles
                                            I-cache, then patched; new code after the
                                            patch; no line requested twice while its burst
                                            is live
uc_check_inval                ucchk         the patch written and its line invalidated two  broadcast in the delivery check
                                            cycles before, one cycle before and in the      cycle
                                            cycle of the refetch transfer; new code after
                                            it; the window from the uop cache in 32 passes
                                            after the refetches that change nothing
uc_evict                      ucevict       as inval_fetch with the uop cache on; the       eviction of a cached window's
                                            patched window from the uop cache in 32 calls,  line
                                            and its line evicted and requested again
                                            without an invalidation in 16 patches
uc_asid_alias                 ucasid        as asid_switch; the loop head from the uop      aliased cached code under two
                                            cache 50 times under each ASID                  ASIDs
uc_fence_i_fill               ucfencei      fence.i released 0 to 11 cycles after it        old patched window at rename
                                            reaches rename; new code after it               behind 6 held fence.i
uc_reset_delivery             hotloop       reset in a cycle of uop-cache delivery,         reset in mid-delivery
                                            redirect and invalidation offered in the first
                                            cycle after it, the program from its start;
                                            uop-cache deliveries after the reset
<test>_uc                     each          the test of that name (straight, inval_fetch,   uops_uop_cache counted
                                            inval_fill, inval_retry, fence_i_line,
                                            fence_i_fill, asid_switch, fusion_sp,
                                            ras_repair, backpressure, sfence_remap,
                                            inval_last_beat) with the uop cache on and
                                            the loop buffer off; the uop cache delivered,
                                            except in fence_i_line and asid_switch, whose
                                            programs cannot hit
hot_loop_lb                   hotloop       as hot_loop with the loop buffer on; 90 % of    replay of a three-window body
                                            the measured uops replayed
hot_loop_lb_legacy            hotloop       as hot_loop_lb with the uop cache off           replay without the uop cache
lb_exit                       lbexit        tracker on; every uop's sp_delta; 50 predicted  exit behind a carried half, an
                                            exits right after replayed uops in each loop    sp adjustment and a vsetvli
lb_call                       lbcall        uops replayed; 100 closing-branch mispredicts;  call in the body
                                            no return mispredict after the 20th exit
lb_fence_i                    lbfence       uops replayed; the patched code after each      fence.i in the loop's line
                                            fence.i
lb_inval                      hotloop       20 invalidations of the loop's lines in cycles  invalidation during replay
                                            of replay
hot_loop_0, hot_loop_4,       hoto0 to      as hot_loop                                     loop head at byte 0, 4, 8, 12
hot_loop_8, hot_loop_12,      hoto16                                                        and 16
hot_loop_16
uc_parity                     ucparity      the patch written to memory and a data bit      data and tag parity errors on
                                            (even passes) or a tag bit (odd passes)         the line of a cached window
                                            flipped in every way of its set, each error
                                            counted before the refetch after the probe;
                                            the new code after it; the window from the
                                            uop cache before the error in 20 passes
uc_vtype_return               ucvret        every crack against the model; 100 loop heads   vector window after vsetvl of
                                            from the uop cache under the vsetvli; a return  three vtypes; vsetvl return
                                            for every vsetvl                                after a younger vsetvli
uc_jump_lost                  ucjump        20 calls after a refetch from the uop cache,    direct jump of a cached window
                                            10 calls after the alias from the decoders,     lost by the main and L0 BTB
                                            50 decode redirects; also run with the L0 BTB
                                            off as uc_jump_lost_l0_off
noncanonical_sv48             canon48       a fetch page-fault uop at 2^47 with pc          sequential fetch across 2^47
                                            0xFFFF_8000_0000_0000, four times; no walk of   under Sv48
                                            an address with bit 47 set
noncanonical_bare             canonbare     a fetch access-fault uop at 2^48 with pc 0,     sequential fetch across 2^48
                                            four times; the testbench places code at        in M mode
                                            address 0
vtype_trap_return             vtrap         16 ``RDR_TRAP`` at ``trap_site``, 12 of them    vtype return in the cycle of a
                                            transferred in the cycle of the return of the   trap; 16 vsetvl after 16 such
                                            vsetvl before it; the whole program within the  traps
                                            watchdog
vsetvl_loop                   vsetloop      reset configuration; every crack and vstate     vsetvl that keeps the vtype in
                                            against the model; a return for each of the     a loop; vsetvl that changes it
                                            24 vsetvl
vsetvl_after                  vsetafter     as vsetvl_loop, 44 vsetvl                       vsetvl loop after vsetvl of
                                                                                            four LMULs
vtype_restore                 vrestore      every crack against the model; 10 mispredicts   restart to an unknown vtype
                                            of ``restore_branch`` that carry an unknown     whose return has arrived
                                            vtype, each sent after the vsetvl's return
walk_faults                   sv48          two page faults and two access faults forced    walker page and access faults
                                            in the walker for two code pages, each taken    in a program run
                                            as a fault uop and restarted; the whole
                                            program after them
axi_error_straddle            axistraddle   access-fault uop with tval at the pc for the    SLVERR on the line of a first
                                            first half and at the next page for the second  half and on the line of a
                                            half, three times each                          second half
sp_disable                    spoff         tracker on; the disable bit written once the    tracker disabled with a
                                            frame's adjustment reaches rename; one sync     nonzero delta (DR-12)
                                            uop with the frame's delta, then no rebased
                                            uop and a delta of zero on every uop
inval_last_beat               smc           the patched line invalidated and requested      invalidation in the cycle of
                                            again with its last beat held, the patch        the last beat of a fill (A15)
                                            written, then the beat released and the line
                                            invalidated from the same edge; the
                                            invalidation in the cycle of the beat in half
                                            of the 32 patches; new code after each
priv_checks, priv_checks_uc   priv          every privileged instruction and CSR access     each rule at every privilege
                                            that the static rules forbid at the privilege   that can break it, in each of
                                            of the last trap-and-redirect transfer is an    12 passes
                                            illegal-instruction fault uop with the
                                            encoding, the legal forms come from the ROM;
                                            the log's privilege equals the port's; uop
                                            cache off, and on in the _uc form
lb_many_entries               lbmany        90 % of the uops of passes 200 to 1,400         lock of a body of 20 entries
                                            replayed by the loop buffer; slots filled per
                                            cycle printed
uc_vector_loop                ucvloop       95 % of the warm deliveries of each loop's      vector windows after vsetvli of
                                            head and second window from the uop cache,      one and of two vtypes per strip
                                            after 20 passes
uc_cold_refill                uccref        as hot_loop; the first loop head from the uop   cold loop of three windows
                                            cache within 20 passes, every head from pass    (DR-17)
                                            100
uc_alt_end                    ucalt         as hot_loop                                     first window with a short and a
                                                                                            long end in turn (DR-17, DR-18)
uc_vtype_tag_life             ucvtag        every crack and vstate against the model; the   uop-cache delivery before the
                                            held returns and returns passed by younger      return of a held vsetvl
                                            ones; no vsetvl takes a tag that an unretired
                                            uop carries unknown before the tag's return,
                                            or an unretired control transfer after it; 10
                                            window heads from the uop cache with an
                                            unknown vtype
uc_fence_i_target             ucfitgt       new code at the target of every fence.i; the    fence.i redirect to a cached,
                                            window from the uop cache on the call before    patched window (DR-19)
                                            the fence.i in 20 passes
uc_sfence_target              ucsftgt       the new page's code at the target of every      sfence.vma redirect to a
                                            sfence.vma; the window from the uop cache on    cached, remapped page (DR-19)
                                            the call before the flush in 20 passes
uc_inval_sweep                ucchk         as uc_check_inval with the invalidation swept   invalidation in cycles 0 to 2
                                            from 3 cycles before to 2 cycles after the      of the lookup pipeline (DR-19)
                                            refetch transfer, four times at each offset
straddle_loop                 strloop       96 window straddles and 16 fetch page faults    straddle and page-straddle
                                            with tval on the second page; the straddling    fault from the uop cache and
                                            window from the uop cache 48 times; also run    from decode
                                            as straddle_loop_no_uc, with no uop from the
                                            uop cache
uc_bank_collide               ucbank        as hot_loop without the target of 5.6 slots;    windows of one loop in one tag
                                            the fill is reported                            bank
uc_long_end                   uclong        as hot_fuse_20; the second window past parcel   shortened hit of a window
                                            7 from the uop cache in an early pass           cached with a longer end
uc_flip_target                ucflip        every PC against the commit log; after the      restart entry that ends past
                                            first phase, 4 mispredicts to the target        the cached end
                                            from the uop cache with the branch taken and
                                            4 with it not taken, 4 of which have the part
                                            past the branch from the decoders; 5 cycles
                                            or fewer on those from the uop cache
uc_overlap_switch             ucoverlap     400 passes of the window, which is entered at   straddling instruction into a
                                            parcel 0 and by a straddling instruction in     window cached with start 0
                                            turn; the window from the uop cache at least
                                            100 times; every record delivered
uc_long_target                ucltgt        as mispredict_latency_uop_cache, with           legacy uops at the merge on the
                                            mispredicts to long_target, a window of 22      uop-cache path (LegacyDropped_C
                                            uops in three uop-cache beats                   of flu_uc_merge)
vsetvl_eight                  vtag8         uop cache off; every resolution and vtype       a window of eight vsetvl behind
                                            return held until eight vsetvl have reached     a window that ends with one
                                            rename, then the whole program within 3,000
                                            cycles of the release
fault_stop                    faultstop     the trap of every fault uop sent 40 cycles      delivery stopped behind an
                                            after it, and no uop at rename in between; at   illegal word and an illegal
                                            least 16 fault uops; every record delivered     crack
priv_fault_stop               priv          as priv_checks, with the trap of every fault    delivery stopped behind
                                            uop sent 40 cycles after it and no uop at       privilege faults
                                            rename in between
fault_stop_end                faultend      uop cache on, loop buffer off; as fault_stop,   no switch into the uop cache
                                            with 24 fault uops; ``next_window`` from the    after a fault uop at the end of
                                            uop cache at least 12 times                     an entry
fault_stop_flush              faultflush    uop cache, loop buffer and L0 BTB off,          a wrong-path fault uop taken by
                                            resolutions 20 to 40 cycles late; no uop at     decode in the cycle of a
                                            rename behind a wrong-path fault uop before     partial flush of a younger
                                            the mispredict; at least 100 such fault uops;   entry, behind a stop at a
                                            every record delivered; also run as             younger entry
                                            fault_stop_flush_uc with the uop cache and
                                            loop buffer on
vsetivli_reserved             vsetimm       vill in the log at all 8 vsetivli and a trap    vsetivli with a reserved zimm
                                            of the vector add behind each; every crack and  bit
                                            vstate against the model; every record
                                            delivered
uc_fuse_disable               fuseoff       fusion and uop cache on, loop buffer off;       fused windows held in the uop
                                            every pair disabled in CFG_FUSE_DISABLE after   cache when fusion is turned off
                                            60 passes; no fused uop from the first
                                            back-end restart after the write; every record
                                            delivered
uc_fusion_off                 fuseoff       as uc_fuse_disable, with fusion_off of          fusion turned off as a whole
                                            CFG_DISABLE written instead
uc_vtype_kept                 ucvkeep       loop buffer off, resolutions 2 to 16 cycles     restart to an unknown vtype
                                            late, the return of the vsetvl at               whose return has been sent
                                            ``vset_site`` held a further 0 to 24 cycles in
                                            steps of 5; after a mispredict that echoes a
                                            tag whose return was sent, no uop with that
                                            tag unknown before the next vsetvl; at least
                                            10 such restarts; ``loop_exit`` from the uop
                                            cache
sync_rom_count                syncrom       tracker on, uop cache and loop buffer off; a    sync uop ahead of a ROM
                                            sync uop before each of the 40 writes of sp;    sequence
                                            the ``uops_rom`` event total equal to the ROM
                                            uops and the sync uops before them at the
                                            port, within 6 uops
sp_csr_head,                  spcsr         fusion and tracker on, uop cache off, and on    ``csrw mscratch, sp`` heading
sp_csr_head_uc                              with the loop buffer off in sp_csr_head_uc;     the group of a jump target at a
                                            one sync uop with imm -32 right before the      delta of -32
                                            OP_DRAIN of the csrw on its first pass and
                                            none later, the uops of the csrw back to back;
                                            at least 100 deliveries of the csrw; every
                                            record delivered
inval_prefetch                linewalk      the line of each of the first two bursts of     invalidation of a line while it
                                            every line invalidated at the AR transfer and   is prefetched
                                            again 1 to 6 cycles later; at least 20
                                            invalidations; no second request of a line
                                            whose burst is live; every record delivered
jal_end_inval                 jalend        fusion on, tracker off; the target's line       straddling jump target whose
                                            invalidated in the cycle after each delivery    line is invalidated, under
                                            of the jal; bits 0 to 6 and 8 of CFG_DISABLE    every setting of the disable
                                            written after each delivery, through all 256    bits
                                            settings twice; no stop of 5,000 cycles; every
                                            record delivered
jal_end_sweep                 jalsweep      as jal_end_inval                                the same with the jal in
                                                                                            back-to-back passes
jal_end_cold                  jalcold       every record delivered                          first jump into a warm line, to
                                                                                            a straddling instruction
restart_fill_latency          branchy       uop cache and loop buffer off, L2 latency 4 to  restarts beside fills of other
                                            40 cycles, 200 traps at ``trap_site``; a        lines
                                            random line of the loop invalidated every 30
                                            to 119 cycles from cycle 2,000; every restart
                                            to a present line within 9 cycles and to a
                                            missing line within 12 + L + 5 cycles (L the
                                            cycles of its fill), those within a cycle of
                                            an invalidation left out; at least 100
                                            restarts to present lines
sweep_restart                 sweep         reset configuration, under which fusion and     restarts while the predictor
                                            tracker are on, retires 1 to 4 cycles after     sweeps its tables after reset
                                            delivery, two traps at ``trap_site``; the
                                            bounds of restart_fill_latency over the first
                                            512 cycles after reset; at least 5 restarts to
                                            present lines
uc_straddle_head              hoth2         uop cache on, loop buffer off; every record     32-bit instructions across
                                            delivered over 2,000 cycles or more; FTQ entry  every window end
                                            order
hot_straddle_50               hots50        as hot_loop; FTQ entry order; every record      hot loop that straddles every
                                            delivered                                       window end
hot_random_12 to              hotr1 to      as hot_straddle_50, named by the body length    random mixed-length hot loops
hot_random_40                 hotr8
hot_random_lb_27,             hotr2, hotr3  as hot_loop_lb; FTQ entry order; every record   random bodies replayed
hot_random_lb_32                            delivered
lb_carry_run                  lbcarry       uop cache and loop buffer on, resolutions 1 to  body whose entries end with
                                            4 cycles after delivery; every record           carried first halves
                                            delivered; FTQ entry order
lb_exit_vset                  lbvset        uop cache off, rename ready in 60 % of cycles,  replay exit with a vsetvl on
                                            resolutions of wrong-path branches, 24          the path after the loop
                                            interrupts; uops replayed; every record
                                            delivered
ftq_tail_h1 to ftq_tail_h7    ftqt1 to      uop cache and loop buffer on, resolutions 1     entry that ends at parcel 14
                              ftqt7         cycle after delivery, retires at once; every    ahead of a straddling mul
                                            record delivered; FTQ entry order; also run as
                                            ftq_tail_slow_h1 to ftq_tail_slow_h7, with
                                            resolutions 4 to 12 cycles late and the usual
                                            retires, and as ftq_tail_legacy_h1 to
                                            ftq_tail_legacy_h7, with the uop cache and
                                            loop buffer off
ftq_tail_alias                ftqalias      as ftq_tail_legacy_h1; also run slow as         entry ended at parcel 14 by a
                                            ftq_tail_alias_slow                             branch of another address space
straddle_inval_retire         strinv        uop cache off; for each delivery of the jump,   retire after invalidations of a
                                            an invalidation of its own of the line of the   straddling target's line
                                            target's first half, 0 to 12 cycles after that
                                            delivery, three passes at each spacing; every
                                            record delivered; FTQ entry order
rom_target_latency            romtgt        uop cache and loop buffer off, rename always    mispredicts, traps and xrets to
                                            ready, 200 traps at ``trap_site``; every        targets that start with a CSR
                                            restart to a present line within 9 cycles,      access
                                            counted apart by whether the target starts
                                            with a ROM instruction; also run as
                                            rom_target_latency_uc, in which a first
                                            group from the uop cache must come within 5
                                            cycles
seq_target_latency            seqtgt        uop cache and loop buffer off, privilege        mispredicts to vector
                                            checks on; every mispredict to a vector         instructions, trap-and-redirects
                                            instruction and every trap-and-redirect to an   to illegal vector cracks and
                                            illegal vector crack or to a privilege-illegal  privilege-illegal system
                                            system instruction in the sweep, at a present   instructions
                                            line, within 9 cycles, at least 100 of each
                                            kind; also run as seq_target_latency_uc, in
                                            which a first group from the uop cache must
                                            come within 5 cycles
ftq_room_restart              ftqroom       uop cache on, loop buffer off, retires 200 to   restarts into the uop cache
                                            240 cycles after delivery; at least 20          with fewer than three FTQ
                                            restarts into the uop cache to the last parcel  entries free
                                            with fewer than three FTQ entries free; every
                                            record delivered; FTQ entry order
false_hit_straddle            falsehit      uop cache and loop buffer off; the store over   false BTB hit on the first half
                                            the c.j held until the line is invalidated,     of a straddling instruction
                                            then the refetch released; every record         after a code rewrite
                                            delivered; FTQ entry order; a false hit at
                                            the site, none in the last 20 passes; also
                                            run as false_hit_straddle_uc
false_hit_asid                falseasid     uop cache and loop buffer off; the checks of    false BTB hit on a straddling
                                            asid_switch; also run as false_hit_asid_uc      instruction from a c.j of
                                                                                            another address space
uc_tail_carry                 uctail        uop cache on, loop buffer off, resolutions 1    restarts at the head of a loop
                                            cycle after delivery, retires at once; every    whose branch ends its entry at
                                            loop head right after a correctly predicted     parcel 14 ahead of a mul in
                                            taken loop branch from the uop cache comes      parcel 15
                                            from the uop cache; every record delivered;
                                            FTQ entry order
shape_uop_cache,              shape1,       resolve delays drawn from the seed (0 to 2      branches that end at parcels 13
shape_loop_buffer,            shape2,       cycles plus 1 to 16); uop cache on and loop     and 14 ahead of parcel 15,
shape_legacy,                 shape3,       buffer off, both on, both off, and the loop     straddling heads and runs, on
shape_legacy_lb               shape4        buffer alone; at least 100 mispredicts; every   every path
                                            record delivered; FTQ entry order; the uop
                                            cache delivered where it is on
shape_backpressure,           shape4,       the checks of shape_uop_cache; uop cache on     the same under back-pressure
shape_backpressure_lb,        shape1,       with rename ready in 60 % of cycles, uop cache  and wrong-path resolutions
shape_wrong_path              shape2        and loop buffer on with rename ready in 70 %,
                                            and uop cache on with rename always ready;
                                            wrong_path_percent 30, 30 and 50 (a wrong-path
                                            conditional branch that reaches rename while a
                                            mispredict waits to be sent is resolved ahead
                                            of it at that chance)
shape_rewrite,                shapew1,      the checks of shape_uop_cache; uop cache on,    sites rewritten between passes
shape_rewrite_lb,             shapew2,      uop cache and loop buffer on, both off, uop     and flushed by fence.i, within
shape_rewrite_legacy,         shapew1,      cache on with the settings of                   and across window ends
shape_rewrite_backpressure,   shapew2,      shape_backpressure, uop cache on, both off
shape_rewrite_inside,         shapew3,
shape_rewrite_inside_legacy   shapew3
shape_asid,                   shapea1       the checks of shape_uop_cache; uop cache on,    random-shape loops of two
shape_asid_legacy                           loop buffer off, and both off                   address spaces at one virtual
                                                                                            address
shape_tail, shape_tail_lb,    shapet1,      the checks of shape_uop_cache; uop cache on,    every entry ended at parcel 14
shape_tail_legacy,            shapet2,      uop cache and loop buffer on, both off, uop     ahead of a 32-bit instruction
shape_tail_backpressure       shapet1,      cache on with the settings of                   across the window end
                              shapet2       shape_backpressure
shape_restart_uop_cache,      shape2,       loop buffer off, uop cache on, off and on;      restarts to targets at every
shape_restart_legacy,         shape3,       rename always ready, L2 latency 4 to 40         parcel of random-shape loops,
shape_restart_quiet           shape1        cycles, resolve delays drawn from the seed (0   beside fills
                                            to 2 cycles plus 1 to 12), ``RDR_TRAP`` to
                                            ``irq_handler`` at the ``trap_site_N`` labels,
                                            at most 400; a random line of the loop code
                                            invalidated every 30 to 119 cycles from cycle
                                            2,000, except in shape_restart_quiet; from
                                            cycle 2,000 the bounds of restart_fill_latency
                                            and a first group from the uop cache within 5
                                            cycles, at least 1,000 restarts to present
                                            lines; at least 100 traps; every record
                                            delivered; FTQ entry order
shape_tail_restart,           shapet1,      as shape_restart_uop_cache,                     restarts to 32-bit instructions
shape_tail_restart_lb,        shapet2,      shape_restart_uop_cache with the loop buffer    in parcel 15
shape_tail_restart_quiet      shapet1       on, and shape_restart_quiet, without the
                                            restart bounds; the restarts served by the uop
                                            cache are reported by target parcel
shape_fault_stop and its      shapef1,      resolve delays drawn from the seed (0 to 2      delivery stopped behind illegal
_lb, _backpressure and        shapef2,      cycles plus 4 to 20), wrong_path_percent 30,    words at drawn parcels
_legacy forms                 shapef3,      the trap of every fault uop sent 10 to 60
                              shapef1       cycles after it; no uop at rename behind a
                                            fault uop before the next redirect; at least
                                            200 fault uops; every record delivered; FTQ
                                            entry order; uop cache on, uop cache and loop
                                            buffer on, uop cache on with rename ready in
                                            70 % of cycles, both off
shape_fault_sweep,            shapef4       as shape_fault_stop, with the uop cache on and  illegal words at every parcel,
shape_fault_sweep_legacy,                   off; in the shape_fault_flush tests 25 % of     16 and 32 bits; flushes behind
shape_fault_flush,                          correctly predicted branches are also resolved  a fault uop
shape_fault_flush_legacy                    as mispredicts to their own next PC
shape_fault_return,           shapef4       uop cache and loop buffer on, every trap sent   restarts behind an illegal word
shape_fault_return_no_uc,                   at once, so that the program's handler returns  at every parcel
shape_fault_return_uc                       behind every illegal word; every record
                                            delivered; FTQ entry order; also run with the
                                            uop cache off and as a ``_uc`` variant
restart_beat_latency          branchy       as restart_fill_latency with L2 latency 2 to    restarts that meet R beats of
                                            24 cycles, a random line of the loop            other lines and restarts in
                                            invalidated every 4 to 15 cycles from cycle     quick succession
                                            1,000 and wrong_path_percent 50, with no added
                                            resolve delay, checked from reset; the log
                                            does not count the wrong-path resolutions that
                                            were sent; at least 20 measured restarts with
                                            a beat of another line in each of cycles -1 to
                                            3, at least 5 with beats in cycles 0 and 2
restart_uc_straddle           branchy       as restart_fill_latency with the uop cache on;  uop-cache restarts to
                                            every restart whose first group comes from the  straddling targets in parcel
                                            uop cache within 5 cycles, at least 20 of them  15 whose window and carried-in
                                            to targets in parcel 15                         window share a way bank
restart_beat_hang             branchy       as restart_beat_latency with the uop cache and  restarts to 32-bit targets in
                                            loop buffer on, L2 latency 4 to 40 cycles and   parcel 15 from the uop cache
                                            a random line of the loop invalidated every 4   while lines are refilled
                                            to 103 cycles from cycle 1,000; every record
                                            delivered; FTQ entry order; at least 20
                                            restarts to a 32-bit instruction in parcel 15
                                            with the first group from the uop cache;
                                            neither the beat counts nor the restart bounds
                                            checked
restart_pair_taken            pairtaken     uop cache on, loop buffer off; the checks of    restart to a straddling
                                            asid_switch; at least 20 restarts to the        instruction in parcel 15 whose
                                            straddling addi, at least 5 trim outcomes of a  entry a stale c.j of another
                                            pair whose target entry was allocated taken     address space ends taken, with
                                                                                            an aligned branch target
restart_pair_jump             pairjump      uop cache on, loop buffer off; the checks of    restart to a c.j in parcel 15
                                            asid_switch; at least 20 restarts to the c.j    whose BTB record a false hit
                                                                                            removed
sync_csr_jump                 syncjmp       fusion and tracker on, uop cache and loop       ``csrw mscratch, sp`` heading
                                            buffer off; a sync uop ahead of each of the 24  the group of a jump target
                                            csrw; uop order at rename; every record         behind ``addi sp, sp, -32``
                                            delivered
sync_sp_sites                 syncsp        fusion and tracker on, uop cache and loop       every CSR access of sp, every
                                            buffer off; uop order at rename; the sync       vector access of sp and
                                            uops against the model, at least 165 CSR        sfence.vma of sp, in a scalar
                                            accesses of sp with a sync and 165 without, 75  run and at jump and taken-
                                            vector accesses with and 75 without; at least   branch targets at and inside a
                                            30 trap-and-redirects to the swap of sp at the  window, with a delta of -32 and
                                            trap vector; every record delivered; also run   without; ``csrrw sp, mscratch,
                                            as sync_sp_sites_uc with the uop cache on and   sp`` at the trap vector of each
                                            as sync_sp_sites_lb with both on, where the     ecall
                                            loop buffer must replay
sync_sp_restart               syncsp        as sync_sp_sites, resolutions 0 to 6 cycles     mispredict restarts to the
                                            late and every correctly predicted branch       same instructions
                                            flushed; at least 192 mispredict restarts to
                                            such instructions
sync_sp_trap                  syncsp        as sync_sp_sites, with 3 traps taken by the     trap-and-redirect into a
                                            back end at a load behind ``addi sp, sp,        handler that starts with
                                            -32``; the handler run in full each time        ``csrrw sp, mscratch, sp``
sync_sp_random                syncrnd       every unit on, rename ready in 70 % of cycles,  160 random sites a pass of a
                                            resolutions 0 to 8 cycles late, a fifth of the  random kind, way, frame,
                                            correctly predicted branches flushed; uop       LMUL and delta, branch
                                            order at rename; CSR and vector accesses of sp  directions drawn at run time
                                            with and without a sync, restarts and
                                            trap-and-redirects to them
restart_run_legacy,           rrun1,        loop buffer off; uop cache off, on, and off     restarts that meet runs of
restart_run_uop_cache,        rrun2, rrun3  with the L0 BTB off; L2 latency 2 to 20 cycles  back-to-back R beats, to jumps
restart_run_l0_off                          with ready bursts returned back to back in      and behind earlier restarts in
                                            runs of 2 to 8, a burst waiting at most 16      the same run
                                            cycles for its run; resolutions 0 to 8 cycles
                                            late, wrong_path_percent 80, a quarter of the
                                            correctly predicted branches flushed, up to
                                            300 ``RDR_TRAP`` at the ``trap_site_N``
                                            labels; 3 to 8 random lines of the loop
                                            invalidated every 30 to 90 cycles from cycle
                                            500; every restart to a present line within 9
                                            cycles, within 5 when its first group comes
                                            from the uop cache in restart_run_uop_cache,
                                            and to a missing line within 12 + W + 5 (W the
                                            cycles to the last beat of its fill), 2 more
                                            with an invalidation in cycle -1 or 0; at
                                            least 300 restarts to present lines, 5 with
                                            cycle 0 at each offset from -2 to 7 of a run
                                            of 4 or more beats, 5 behind two earlier
                                            restarts or fetch redirects in one run and 20
                                            to a jump; at least 10 runs of 8 or more beats
                                            and 100 traps; every record delivered; FTQ
                                            entry order
restart_run_report            beatrun       uop cache and loop buffer off; L2 latency 6 to  restarts behind a loop exit
                                            12 cycles, runs of 2 to 4 bursts; resolutions   while the lines past it are
                                            2 to 4 cycles late, 30 % of the correctly       refilled in runs
                                            predicted branches flushed; the lines from
                                            0x180 to 0x400 bytes past the start
                                            invalidated as each pass starts; the restart
                                            bounds of restart_run_legacy, at least 30
                                            restarts to present lines and one that meets a
                                            run of 4 or more beats; the first 20 runs and
                                            their restarts reported; every record
                                            delivered
restart_beat_run              beatcold      uop cache and loop buffer off; 24 rounds from   restarts to present lines
                                            reset, 23 of 400 cycles and the last to the     inside runs of back-to-back
                                            end of the program, each at an L2 latency of 3  beats while the loop branch is
                                            to 14 cycles with the two beats of a burst in   learned from cold
                                            consecutive cycles and ARREADY high;
                                            resolutions 2 to 5 cycles after their uop,
                                            wrong_path_percent 50; every restart to a
                                            present line within 9 cycles, and within 12
                                            counting those with an invalidation near;
                                            every restart to a missing line within
                                            12 + L + 5; at least 100 restarts to present
                                            lines, 10 of them with a beat offered in each
                                            of cycles 0 to 2; every record of the last
                                            round delivered
<test>_no_uc                  each          the test of that name (fusion_sp,               corner cases with the uop cache
                                            fence_i_fill, asid_switch, ras_repair) with     off
                                            the uop cache off; no uop from the uop cache
hot_lb_wrap_carry             lbwrap        as hot_loop_lb; FTQ entry order; every record   replay with the one entry with
                                            delivered                                       a carry-out third at the wrap
hot_lb_half_25,               lbh25,        as hot_loop_lb, but 90 % of the measured uops   bodies that are never locked,
hot_lb_half_33,               lbh33, lbh40  from the uop cache; FTQ entry order; every      every window ending with a
hot_lb_half_40                              record delivered                                first half
hot_lb_long_105,              lbl105,       uop cache and loop buffer on, tracker on in     hot loops that the loop buffer
hot_lb_long_90,               lbl90,        hot_lb_sp_delta; rename always ready,           refuses: more than 64 uops, a
hot_lb_csr,                   lbrom, lbsp   resolutions and retires at once; 5.6 or more    ROM uop, a net stack delta
hot_lb_sp_delta                             of 6 slots filled over 20,000 cycles from the
                                            500th delivery of loop_head; no measured uop
                                            replayed; every record delivered
uc_tail_restart               uctailx       uop cache and loop buffer on, resolutions 1     loop-branch mispredicts to the
                                            cycle after delivery, retires at once; every    head of a loop whose branch
                                            carried fetch reads the last parcel of its      ends its entry at parcel 14
                                            entry; every record delivered; FTQ entry order  ahead of a mul in parcel 15
hot_lb_long_73,               hotl1, hotl2  every disable bit 0; rename always ready,       bodies of more than 64 uops in
hot_lb_long_200                             resolutions, retires and vtype returns at       blocks that each end with a
                                            once; 5.6 or more of 6 slots filled over        taken transfer
                                            20,000 cycles from the first delivery of
                                            loop_head 8,000 cycles or more after its
                                            first and no earlier than its 50th; 90 % of
                                            the measured uops from the uop
                                            cache or the loop buffer; FTQ entry order;
                                            every record delivered
hot_lb_stack, hot_lb_nested   hotl4, hotl6  as hot_lb_long_73                               a net stack delta a pass; an
                                                                                            inner loop that locks inside a
                                                                                            long outer body
hot_lb_rom, hot_lb_vsetvl     hotl3, hotl5  as hot_lb_long_73, without the uop-cache        a CSR read or a vsetvl in the
                                            share                                           body
hot_long_200, hot_rom         hotl2, hotl3  as hot_lb_long_200 and hot_lb_rom, loop         references with the loop
                                            buffer off                                      buffer off
single_step_hot               hotf20        every disable bit 0, single_step on every       a hot loop with four fusion
                                            redirect from the first after reset; no uop     pairs run under single-step
                                            from the uop cache or the loop buffer, no
                                            fused uop and no uop_cache_miss event in the
                                            run; every record delivered
single_step_mixed             stepmix       every disable bit 0, single_step drawn for      ecalls and mispredicts that
                                            each redirect but the first after reset,        enter and leave single-step
                                            resolutions 0 to 6 cycles late; no              around a hot loop
                                            uop_cache_miss event, no uop from the uop
                                            cache or the loop buffer and no fused uop
                                            under single-step; uop_cache_miss events and
                                            uops from the uop cache outside it; at least
                                            ten redirects with single_step and ten
                                            without; every record delivered
step_clear_latency            stepclr       loop buffer off, every other disable bit 0,     restarts that clear
                                            rename always ready; after 2,000 cycles of      single_step, keep it clear,
                                            warm-up, in which the 500 cycles ahead of the   set it or keep it set, at a
                                            first restart take no uop from the decoders     window held in the uop cache
                                            or the ROM, an RDR_TRAP to loop_head with
                                            ``ftq_valid`` 1 every 200 to 400 cycles,
                                            single_step drawn for each but the first
                                            redirect after reset; each restart with
                                            single_step clear whose head window the uop
                                            cache delivered before and after it reaches
                                            rename within 5 cycles with its first group
                                            from the uop cache, at least ten that clear
                                            single_step and ten that keep it clear; each
                                            restart that sets it within 9 cycles and not
                                            from the uop cache; the checks of
                                            single_step_mixed under single-step; every
                                            record delivered
step_clear_latency_lb         stepclr       as step_clear_latency with the loop buffer on   the same with the loop buffer
                                                                                            locked between restarts
restart_straddle_evict        strevict      uop cache and loop buffer off; resolutions and  trap-and-redirects to a
                                            retires 1 to 2 cycles late; the ecall goes      straddling target while a
                                            straight to 0x80001ffe. A restart whose lines   wrong-path fill of a ninth line
                                            were installed since the last fence.i, while    of its second line's set
                                            at most eight lines of their set had a read     chooses its victim
                                            address valid by the restart's transfer
                                            cycle, reaches rename within 9 cycles and
                                            reads none of its lines. One with a missing
                                            line does within 12 cycles plus L + 5 for each
                                            missing line and the cycles with the read
                                            address valid for another line before its own,
                                            and one whose line may have been evicted
                                            within the larger bound. At least 20
                                            trap-and-redirects to 0x80001ffe with both
                                            lines present and 20 fence.i restarts to it;
                                            every record delivered
restart_straddle_fence        strfence      as restart_straddle_evict with the uop cache    fence.i restarts to a
                                            and loop buffer on and an L2 latency of 4 to    straddling target while
                                            80 cycles; a restart whose first group comes    prefetches of the pass fill its
                                            from the uop cache within 5 cycles; at least    second line's set
                                            20 fence.i restarts to 0x80001ffe and 20
                                            mispredicts
uc_miss_restarts              ucmiss        loop buffer off; after 80 cycles of uop-cache   restarts to the last parcel, the
                                            delivery, trap-and-redirects to last_parcel,    head and the middle of cached
                                            loop_head and mid_window and fusion-suppress    windows, and refetches of a
                                            refetches of fuse_site in turn; in every        fused pair
                                            compared stretch one uop_cache_miss event per
                                            legacy entry; at least five compared restarts
                                            to last_parcel and five refetches with legacy
                                            entries; every record delivered
============================  ============  ==============================================  ===============================

The patch tests take expected code from the trace, in which Spike runs
every patch at once. The back end discards everything delivered between
the store and the refetch, so only fetches after the invalidation reach the
check, as section 4.9 of doc/interface.rst requires. The parity tests flip
the bits through hierarchical references into the data macro models and
the tag flop arrays. The false-hit tests count the early redirects of
decode through a hierarchical reference to the redirect record between
decode and the FTQ, because early redirects are not seen at the ports.
ftq_room_restart reads the restart, allocation and free-space signals of
the FTQ to time a restart from the allocation of its target entry,
uc_tail_restart reads each carried fetch request and the end parcel of its
entry, and restart_pair_taken counts trim outcomes together with the
taken flag of the head entry. These are the only places where the
testbench reaches into the design.
In uc_parity only the parity error removes the old bytes of the patched
line, so a cached window that survives it delivers the old
instruction, which the log does not hold. The probe is a CSR read in the
patched window and is never cached, so its fetch reads the line from the
I-cache. In sp_adjust_trap a trap-and-redirect at an adjustment
is made with ``RDR_REFETCH``, whose echoed state follows the same rule as a
trap and which restarts at the adjustment. In trap_sp_adjust it is a real
``RDR_TRAP`` into a handler that the program contains but the reference
simulator never runs. That test shows that the front end starts the
handler with the echoed delta and vtype and resumes after the xret with the
adjustment applied once. It does not show that an architectural interrupt
leaves the program's results intact, which is the back end's part, and the
echoed values themselves come from the back-end model.

The uop-cache and loop-buffer tests check at the event port that the path
under test delivered. A uop transferred to rename is counted as delivered
by the uop cache when ``uops_uop_cache`` is not zero within one cycle of
the transfer, and as replayed by the loop buffer likewise with
``uops_loop``. Shares over a measurement window are sums of these counts
over its cycles. A restart is counted as served by the uop cache only when
``uops_uop_cache`` is the one uop count that is not zero in the cycle after
the transfer of its first group. A test fails when its path did not deliver, so a run that
bypassed the path is never a pass. The commit log and the reference model
check every uop whatever its path.

Every test also checks the following at the ports: a contiguous rename
valid mask, a held group while ``rename_ready_i`` is low, no ready or valid
output and no event in reset or in the two cycles of the reset
synchronizer, the AXI request form (WRAP, two beats of 32 bytes, fixed
ARCACHE and ARPROT, a half-line address), no reuse of a busy ARID, no
second burst of a line whose burst is neither complete nor killed, one walk
at a time, the configuration registers read back and the identification
register, and event totals (the four uop counts add up to the uops
transferred, and the empty-slot count matches the port). An invalidation or
fence.i kills the L2 model's bursts of its lines at the falling edge after
its transfer. A fence.i also kills the request valid at the AR port then,
because a miss buffer allocated in the transfer cycle is killed and sends
its address one cycle later. An invalidation does not kill a request of its
line that is still waiting at the port, because that request transfers
after the invalidation and reads the new bytes, so a second request of the
line while that burst is outstanding is an error. This rule
(``strict_line_kill`` of the L2 model) is relaxed with
``+lenient_line_kill``, under which an invalidation also kills such a
request. The event lines may lag the port by one cycle, so the totals may differ by one cycle's worth of
slots at the end of a run and by the counts of the cycle in which a reset is
asserted, which the reset clears.

Every test also checks the ``uop_cache_miss`` event against the stretches
in which uop-cache lookups are off. A stretch starts at a redirect
transfer. Lookups are off in it when the redirect sets ``single_step`` or
``uop_cache_off`` was written at or before the redirect's edge. It ends at
the next redirect, at a reset, or at a write that changes ``uop_cache_off``
unless ``single_step`` holds lookups off. After such a write the next
mispredict transfer starts a stretch, because every entry of its new path
is allocated after the write. Events are counted from the fourth edge
after the transfer up to the edge that ends the stretch, so
that the events of requests made on the old path or under the old
register value are left out. No ``uop_cache_miss`` event and no uop from
the uop cache may be counted in a stretch with lookups off, and no uop
from the loop buffer under single-step. A ``_no_uc`` test must count
cycles in such a stretch. When the first redirect after a reset finds
lookups on and a uop of its path reaches rename, at least one
``uop_cache_miss`` must be counted before the next reset, because the uop
cache is empty and the entry came from the legacy path.

Every test also compares the ``uop_cache_miss`` events with the FTQ entries
that the legacy path delivered, in each stretch between two back-end
restarts (trap-and-redirects and mispredicts) where both are known at the
ports. A rename group is taken from the legacy path when the decoder and
ROM counts of the next cycle hold all its uops, and from the uop cache when
the uop-cache count does. A stretch is compared when lookups are on in it
and both of its ends are quiet. An end is quiet when, in the 80 cycles
before the restart, rename was ready, every uop came from the uop cache,
at least 192 of them came, and no ``uop_cache_miss``, predictor override or
decode redirect event was counted. Legacy fetch takes an entry only after
every older entry has passed the merge (doc/ftq.rst, section 10.3), and 192
uops are more than the uop queue and the stages ahead of it hold, so no
legacy request made on the stretch's path is left undelivered at its end.
A stretch is left out when it holds a predictor override or decode
redirect event, an invalidation, a configuration write, a loop-buffer uop,
a rename group from both paths, an entry from both paths, an FTQ entry
without uops, or a first uop at offset -1. In a compared stretch the events
must equal the entries whose uops came from the legacy path. Each test
prints how many stretches were compared. In ``make top-tests`` at seed 1,
291 stretches were compared in 11 tests, and only the 78 of
uc_miss_restarts held legacy entries.

5.2 Status
----------

The results in the following table come from one run of ``make test`` at
seed 1 on the RTL of this release. In that run the 58 unit runs passed,
and ``make top-tests`` gave 255 passes and 7 known failures, with no other
failure. Every failing test is listed in dv/top/known_failures,
which gives the reason in full. The figures are those that the tests print.

=============================  =======  ==================================================
test                           result   note
=============================  =======  ==================================================
straight_ipc                   pass     6.038 instructions per cycle
mispredict_latency             pass     79 warm mispredicts, worst 9 cycles
mispredict_latency_uop_cache   pass     38 warm redirects, all from the uop cache, worst
                                        5 cycles
taken_l0, taken_main_btb       pass     1.000 and 2.000 cycles per taken jump
straddle_fault to              pass     9 tests; ras_repair no return mispredict after
asid_switch                             the repaired branch; fence_i_fill 3 fence.i, 1
                                        with the patched line's burst held
fusion_sp, sp_adjust_trap      pass     121 fused pairs of 7 kinds and 36 sync uops each,
                                        6 refetches at adjustments in sp_adjust_trap; a
                                        wrong-path read outside memory is answered with
                                        DECERR (2 error beats, doc/interface.rst, section
                                        4.8)
inval_fetch, inval_fill,       pass     32 patches each, every fill of the old line held
inval_retry, fence_i_line               in all but inval_fetch, 32 retried requests in
                                        inval_retry, 32 fence.i with the burst
                                        outstanding in fence_i_line
axi_error                      pass     16 error beats, every record delivered with the
                                        fetch faults
parity                         pass     one data and one tag parity event
sfence_walk                    pass     six sfence.vma, each during a walk
walk_other_asid                pass     one mret into the page under ASID 2 with the ASID
                                        1 walk of the page in flight, no fault uop there
reset_walk                     pass     reset after 31 of 67 records with one walk and one
                                        burst outstanding, redirect taken at the third edge
trap_sp_adjust                 pass     six traps, 42 handler instructions, one sync uop
sfence_remap                   pass     eight sfence.vma, old code fetched ahead behind six
                                        of them
eleven ``_fused`` variants     pass
vsetvl_tags                    pass     eight restarts into one entry, a vsetvl queued at
                                        each, 68 of 68 records delivered
masked_fma                     pass     64 masked multiply-adds cracked into five-uop parts
hot_loop, hot_fuse_20,         pass     6.000 of 6 slots, every measured uop from the uop
hot_fuse_24, hot_fuse_28,               cache
hot_wide_24, uc_two_ways
uc_trim_bp2                    pass     3,343 BP2 overrides, 1,493 predicted-taken
                                        branches, all from the uop cache
uc_stale_hint, uc_cold_loop,   pass     uc_stale_hint 66 of 72 first hops from the uop
uc_btb_alias, uc_asid_alias,            cache, uc_cold_loop 40 of 40 restarts hit again,
uc_evict, uc_check_inval                uc_btb_alias 145 aliased windows from the uop
                                        cache, uc_asid_alias 116 and 112 loop heads from
                                        the uop cache under ASID 1 and 2, uc_evict 53 of
                                        85 requests of the patched line after an
                                        eviction, uc_check_inval 103 of 192 passes from
                                        the uop cache
uc_fence_i_fill,               pass     uc_fence_i_fill 24 fence.i, the patched window
uc_inval_race,                          behind 21 of them; uc_inval_race 3 invalidations
uc_reset_delivery                       at each offset from 2 to 13 cycles
twelve ``_uc`` variants        pass     2 (sfence_remap_uc) to 3,102 (backpressure_uc)
                                        uops from the uop cache in the ten that print
                                        it; fence_i_line_uc and asid_switch_uc without
                                        the delivery check, because smcfence clears the
                                        uop cache before every pass and every window of
                                        asid holds an ecall
uc_vtype_exit                  pass     489 of 491 predicted-taken branches and 1,482
                                        shared windows from the uop cache
hot_loop_lb,                   pass     6.000 of 6 slots each, every measured uop replayed
hot_loop_lb_legacy                      by the loop buffer
lb_exit, lb_call, lb_fence_i,  pass     lb_exit 91 exits after the straddle and 90 after
lb_inval                                the vsetvli, lb_call no return mispredict after
                                        the 20th exit, lb_fence_i 31 redirects, lb_inval
                                        20 invalidations in replay
latency_uc_straddle            pass     40 of 40 warm mispredicts from the uop cache,
                                        worst 5 cycles, none from the legacy path
uc_straddle_switch             pass     299 first windows and 297 straddling loop heads
                                        from the uop cache, 601 path switches
uc_carried_patch               fails    23 of 128 deliveries of the window ahead of the
                                        patched half from the uop cache, against 32.
                                        Legacy fetch sends all four passes of a patch
                                        while the patched line is refetched.
hot_loop_0, hot_loop_4,        pass     6.000 of 6 slots each, every measured uop from the
hot_loop_8, hot_loop_12,                uop cache
hot_loop_16
uc_parity                      pass     12 data and 12 tag parity errors, each counted
                                        before the refetch; the window from the uop cache
                                        before the error in 21 of 24 passes
uc_jump_lost                   pass     36 of 80 warm calls from the uop cache, 17 of 40
                                        calls after the alias from the decoders, 158
                                        decode redirects
uc_jump_lost_l0_off            fails    0 of 80 warm calls from the uop cache, although
                                        the jump was predicted taken in all 80; 40 of 40
                                        calls after the alias from the decoders. Why no
                                        switch into the uop cache follows was not
                                        analysed.
vtype_trap_return              pass     16 traps, each transferred in the cycle of the
                                        vsetvl's return
vsetvl_loop, vtype_restore,    pass     vtype_restore 23 mispredicts that carry an unknown
walk_faults, inval_last_beat            vtype; walk_faults two page and two access faults;
                                        inval_last_beat 32 of 32 invalidations in the cycle
                                        of the last beat
axi_error_straddle,            pass     axi_error_straddle 14 error beats; sp_disable one
sp_disable                              sync uop at the disable
noncanonical_sv48,             pass     four fault uops each, no walk above 2^47
noncanonical_bare
uc_vtype_return, vsetvl_after  pass     120 and 44 vtype returns, in vsetvl_after one
                                        for each of its 44 vsetvl
priv_checks, priv_checks_uc    pass     96 read-only writes at M, 12 mret, 180 CSR-level
                                        and 36 read-only faults at S, 12 each of mret,
                                        sret, wfi and sfence.vma, 240 CSR-level and 36
                                        read-only at U; 727 uops from the uop cache in the
                                        _uc form, because every sfence.vma at M and S
                                        clears it
lb_many_entries                pass     every uop of passes 200 to 1,400 replayed, 2.950
                                        of 6 slots per cycle
uc_vector_loop                 pass     one vtype 4,480 of 4,480 heads and second windows
                                        from the uop cache; two vtypes 2,240 of 2,240
uc_cold_refill                 pass     loop head from the uop cache from pass 2, 6.000 of
                                        6 slots
uc_alt_end                     pass     6.000 of 6 slots, every measured uop from the uop
                                        cache
uc_vtype_tag_life              pass     19 window heads from the uop cache with the vtype
                                        unknown, 864 vsetvl tags checked
uc_fence_i_target,             pass     40 fence.i and 46 sfence.vma to the changed
uc_sfence_target                        window, cached on the call before in 31 and 35
                                        passes
uc_inval_sweep                 pass     5 or 6 invalidations at each offset from -3 to 2
                                        cycles
straddle_loop,                 pass     96 window straddles and 16 page-straddle faults
straddle_loop_no_uc                     each, 88 straddling windows from the uop cache
four <test>_no_uc variants     pass     no uop from the uop cache
uc_bank_collide                pass     6.000 of 6 slots, every measured uop from the uop
                                        cache (no target)
uc_long_end                    pass     6.000 of 6 slots, every measured uop from the uop
                                        cache; the second window past parcel 7 from the
                                        uop cache 61 times in the early passes
uc_flip_target                 pass     109 of 128 warm mispredicts to the target with the
                                        branch taken and 139 of 139 with it not taken from
                                        the uop cache, worst 5 cycles; 19 of those with
                                        the part past the branch from the decoders
uc_overlap_switch              pass     the window entered at parcel 0 from the uop cache
                                        in 187 of 400 passes, 394 path switches
uc_long_target                 pass     95 of 95 warm mispredicts to long_target from the
                                        uop cache, worst 5 cycles
vsetvl_eight                   pass     40 vsetvl at rename, 118 of 118 records delivered
fault_stop                     pass     16 fault uops, each holding its trap for 40
                                        cycles, no uop behind them
priv_fault_stop                pass     648 fault uops, each holding its trap for 40
                                        cycles, no uop behind them; the privilege faults
                                        of priv_checks
fault_stop_end                 pass     24 fault uops, each holding its trap for 40
                                        cycles, no uop behind them; ``next_window`` from
                                        the uop cache 23 of 24 times
fault_stop_flush,              pass     419 and 344 wrong-path fault uops, no uop behind
fault_stop_flush_uc                     them, 7,344 and 7,984 predictor overrides
vsetivli_reserved              pass     8 vsetivli with vill in the log, 8 traps of the
                                        vector add
uc_fuse_disable,               pass     1,034 fused pairs and 2,306 uops from the uop
uc_fusion_off                           cache before the write each; after the first
                                        restart behind it no fused uop and 5,729 uops from
                                        the uop cache
uc_vtype_kept                  pass     218 restarts that echo a tag whose return was
                                        sent, 2,495 uops checked after them, none with
                                        that tag unknown; ``loop_exit`` from the uop cache
                                        239 of 240 times
sync_rom_count                 pass     ``uops_rom`` 204, equal to the count at the port;
                                        40 sync uops
inval_prefetch                 pass     161 bursts, 232 invalidations, no second request
                                        of a live line
jal_end_inval, jal_end_sweep   pass     513 jal deliveries and 513 invalidations of the
                                        target's line each
jal_end_cold                   pass     every record delivered
restart_fill_latency           pass     4,339 mispredicts and 354 trap-and-redirects to
                                        present lines, each 9 cycles; 98 restarts to
                                        missing lines within 12 + L + 5 cycles, 226 left
                                        out for an invalidation
sweep_restart                  pass     19 mispredicts and 4 trap-and-redirects to present
                                        lines in the first 512 cycles, 18 of the
                                        mispredicts at 5 cycles and the others at 9; one
                                        restart to a missing line
uc_straddle_head               pass     99,017 instructions over 17,079 cycles, 98,558
                                        from the uop cache, 99,000 FTQ order checks
hot_straddle_50,               pass     6.000 of 6 slots each, every measured uop from the
hot_random_12 to                        uop cache
hot_random_40
hot_random_lb_27,              pass     6.000 of 6 slots each, every measured uop replayed
hot_random_lb_32                        by the loop buffer
lb_carry_run                   pass     2,000 loop heads, 87,532 uops from the uop cache
                                        and 543 from the decoders, none replayed
lb_exit_vset                   pass     2,702 replayed uops, 13 loop-branch mispredicts,
                                        19 wrong-path resolutions, 24 traps
ftq_tail_h1 to ftq_tail_h7     pass     1,229 to 1,261 loop-branch mispredicts, 37,557 to
                                        50,159 uops from the uop cache, 32,885 to 43,441
                                        FTQ order checks
ftq_tail_slow_h1 to _h7        pass     1,258 to 1,265 loop-branch mispredicts, 64,697 to
                                        78,790 uops from the uop cache, 48 replayed from
                                        h3 on, 32,858 to 43,445 FTQ order checks
ftq_tail_legacy_h1 to _h7      pass     878 to 883 loop-branch mispredicts, no uop from
                                        the uop cache, 33,238 to 43,817 FTQ order checks
ftq_tail_alias,                pass     420 passes each, 108 and 94 loop-branch
ftq_tail_alias_slow                     mispredicts, 21,289 and 21,316 FTQ order checks
straddle_inval_retire          pass     60 invalidations of the target's line, all
                                        accepted
rom_target_latency             pass     1,479 mispredicts and 500 trap-and-redirects to
                                        present lines that start with a ROM instruction
                                        and 1,653 mispredicts and 500 trap-and-redirects
                                        to ordinary targets, each 9 cycles
rom_target_latency_uc          pass     1,444 mispredicts and 500 trap-and-redirects to
                                        ROM targets take 9 cycles; 1,349 first groups
                                        from the uop cache, each 5 cycles
seq_target_latency             pass     879 mispredicts to vector instructions, 200
                                        trap-and-redirects to illegal vector cracks and
                                        400 to privilege-illegal system instructions,
                                        each 9 cycles
seq_target_latency_uc          pass     888 mispredicts to vector instructions, 876 of
                                        them 5 cycles from the uop cache and 12 in 9
                                        cycles; 200 and 400 trap-and-redirects as in
                                        seq_target_latency, each 9 cycles
ftq_room_restart               pass     850 loop-branch mispredicts, 85 restarts into the
                                        uop cache with fewer than three entries free, 34
                                        of them to the last parcel, each first uop 5
                                        cycles after the target's allocation
false_hit_straddle,            pass     3 false-hit redirects to the patch site, the last
false_hit_straddle_uc                   after 32 of its 60 deliveries; 336 uops from the
                                        uop cache in false_hit_straddle_uc
false_hit_asid                 pass     14 false-hit redirects to 0x4000005e in 8 runs
false_hit_asid_uc              pass     10 false-hit redirects to 0x4000005e; 2,952 uops
                                        from the uop cache
hot_lb_wrap_carry              pass     6.000 of 6 slots, every measured uop replayed by
                                        the loop buffer
hot_lb_half_25,                pass     6.000 of 6 slots each, every measured uop from
hot_lb_half_33,                         the uop cache
hot_lb_half_40
uc_tail_carry                  pass     1,167 loop heads after a taken loop branch from the
                                        uop cache, none from the decoders; 199 entry-branch
                                        and 26 loop-branch mispredicts, 16,364 FTQ order
                                        checks
shape_uop_cache,               pass     2,682 to 3,548 mispredicts; 266,349 and 273,165
shape_loop_buffer,                      uops from the uop cache in the first two, 1,087
shape_legacy, shape_legacy_lb           and 945 replayed with the loop buffer on; 109,070
                                        to 131,664 FTQ order checks
shape_backpressure,            pass     3,683, 3,269 and 3,553 mispredicts, 1,133, 959 and
shape_backpressure_lb,                  2,086 wrong-path resolutions; 109,174 to 131,659
shape_wrong_path                        FTQ order checks
shape_rewrite,                 pass     2,481 to 3,247 mispredicts, 699 wrong-path
shape_rewrite_lb,                       resolutions in shape_rewrite_backpressure;
shape_rewrite_legacy,                   35,435 to 70,730 uops from the uop cache where it
shape_rewrite_backpressure,             is on; 88,996 to 124,421 FTQ order checks
shape_rewrite_inside,
shape_rewrite_inside_legacy
shape_asid, shape_asid_legacy  pass     1,938 and 1,799 mispredicts, 143,467 uops from the
                                        uop cache in shape_asid; 69,673 and 69,812 FTQ
                                        order checks
shape_tail, shape_tail_lb,     pass     2,664 to 3,243 mispredicts, 829 wrong-path
shape_tail_legacy,                      resolutions in shape_tail_backpressure; 107,484 to
shape_tail_backpressure                 126,858 FTQ order checks
shape_restart_uop_cache,       pass     3,460, 2,721 and 3,229 mispredicts and 801
shape_restart_legacy,                   trap-and-redirects each; to present lines, each 9
shape_restart_quiet                     cycles, and 2,358 and 3,290 first groups from the
                                        uop cache, each 5 cycles; 44 restarts to missing
                                        lines in each of the first two within 12 + L + 5
                                        cycles, 125 and 96 left out for an invalidation
shape_tail_restart,            pass     2,935, 3,168 and 3,080 mispredicts and 801
shape_tail_restart_lb,                  trap-and-redirects each; 1,861, 2,059 and 3,393
shape_tail_restart_quiet                restarts from the uop cache to a 32-bit
                                        instruction in parcel 15, worst 5 cycles, which
                                        these tests print but do not check
shape_fault_stop with its      pass     404 to 828 fault uops, each holding its trap, no
_lb, _backpressure and                  uop behind them; 818 to 1,280 mispredicts, 357 of
_legacy forms,                          them flushes at correctly predicted branches in
shape_fault_sweep,                      each shape_fault_flush test; 97 to 251 wrong-path
shape_fault_sweep_legacy,               resolutions
shape_fault_flush,
shape_fault_flush_legacy
shape_fault_return,            pass     1,657 redirects each; 28,141 and 29,060 uops from
shape_fault_return_no_uc,               the uop cache in shape_fault_return and
shape_fault_return_uc                   shape_fault_return_uc
restart_beat_latency           pass     2,841 mispredicts and 245 trap-and-redirects to
                                        present lines, each 9 cycles, 321 to 347 of them
                                        with a beat of another line in each of cycles -1
                                        to 3 and 43 with beats in cycles 0 and 2; 372
                                        restarts to missing lines within 12 + L + 5
                                        cycles, 1,769 left out for an invalidation
restart_uc_straddle            pass     1,523 mispredicts and 126 trap-and-redirects with
                                        the first group from the uop cache, each 5
                                        cycles, 111 of them to parcel 15
uc_tail_restart                pass     400 passes, 29 loop-branch mispredicts, 9 carried
                                        fetches, none past the end of their entries;
                                        11,574 FTQ order checks
restart_beat_hang              pass     4,845 mispredicts, 0 wrong-path resolutions, 200
                                        injected traps, 192 restarts to a 32-bit
                                        instruction in parcel 15, 63 of them with the
                                        first group from the uop cache; 41,848 FTQ order
                                        checks
restart_pair_taken             pass     48 restarts to the straddling addi, none with the
                                        first group from the uop cache, 185 false-hit
                                        redirects there, 41 trim outcomes of a pair whose
                                        target was allocated taken
restart_pair_jump              pass     48 restarts to the c.j, none with the first group
                                        from the uop cache
hot_lb_long_73,                pass     6.000 of 6 slots each, every measured uop from the
hot_lb_long_200,                        uop cache
hot_lb_stack
hot_lb_nested                  fails    3.075 of 6 slots, 0.243 of them replayed; the
                                        inner loop locks at its fifth of eight iterations
                                        and each exit leaves 11 empty cycles
hot_lb_rom, hot_rom            fails    2.565 of 6 slots with the loop buffer on and off,
                                        0.153 of them from the decoders
hot_lb_vsetvl                  fails    2.714 of 6 slots, 0.140 of them from the
                                        decoders
hot_lb_long_105,               pass     6.000 of 6 slots each, every measured uop from the
hot_lb_long_90,                         uop cache, none replayed
hot_lb_sp_delta
hot_lb_csr                     fails    2.409 of 6 slots, of the measured uops 40,950 from
                                        the uop cache, 5,460 from the decoders and 1,820
                                        from the ROM, none replayed. The CSR read of every
                                        pass comes from the sequencer ROM through the
                                        legacy path, because sequencer output is never
                                        cached.
sp_csr_head,                   pass     100 deliveries of the csrw each, one sync uop with
sp_csr_head_uc                          imm -32 ahead of the first; 90 uops from the uop
                                        cache in sp_csr_head_uc
sync_csr_jump                  pass     48 sync uops, one ahead of each of the 24 csrw;
                                        308 uops checked for order
sync_sp_sites,                 pass     1,040 sync uops each; ROM sequences naming sp 185
sync_sp_sites_uc,                       with a sync and 216 without, vector cracks 75 with
sync_sp_sites_lb                        and 363 without; 91, 106 and 106 mispredicts and
                                        30 trap-and-redirects to such instructions; 1,532
                                        uops from the uop cache in sync_sp_sites_uc, 881
                                        from the uop cache and 624 replayed in
                                        sync_sp_sites_lb
sync_sp_restart                pass     337 mispredicts to such instructions, 259 of them
                                        flushes of correct predictions
sync_sp_trap                   pass     1,046 sync uops, 33 trap-and-redirects to such
                                        instructions
sync_sp_random                 pass     920 sync uops; ROM sequences naming sp 268 with a
                                        sync and 161 without, vector cracks 96 with and 48
                                        without; 42 mispredicts and 36 trap-and-redirects
                                        to them; 596 uops from the uop cache
restart_run_legacy,            pass     2,454, 2,351 and 2,442 restarts to present lines,
restart_run_uop_cache,                  worst 9 cycles, 590 of them from the uop cache in
restart_run_l0_off                      restart_run_uop_cache, worst 5 cycles; 349, 413
                                        and 357 restarts to missing lines within 12 + W +
                                        5 cycles; 526, 595 and 506 runs of 8 or more
                                        beats; 286, 266 and 300 injected traps
restart_run_report             pass     642 restarts to present lines, worst 9 cycles, one
                                        of them meeting a run of 4 or more beats; 2
                                        restarts to missing lines; 7 runs of beats, the
                                        longest 12
hot_long_200                   pass     6.000 of 6 slots, every measured uop from the
                                        uop cache
restart_beat_run               pass     615 restarts to present lines, worst 9 cycles, 12
                                        of them with a beat offered in each of cycles 0 to
                                        2; 24 restarts to missing lines within 12 + L + 5
                                        cycles; 580 beats, 27 cycles with a beat held on
                                        the R channel
single_step_hot                pass     51,417 cycles under single-step, no uop_cache_miss
                                        event, no uop from the uop cache or the loop
                                        buffer, no fused pair
single_step_mixed              pass     46 of 97 redirects with single_step; under it
                                        5,708 cycles with no uop_cache_miss event, no uop
                                        from the uop cache or the loop buffer and no fused
                                        uop; with lookups on 7,797 cycles, 585 events and
                                        8,755 uops from the uop cache
step_clear_latency,            pass     27 restarts that clear single_step and 19 that
step_clear_latency_lb                   keep it clear reach rename in 5 cycles from the
                                        uop cache in each test; 28 that set it take 9
                                        cycles from the decoders; no uop_cache_miss event
                                        under single-step
restart_straddle_evict         pass     97 of 100 trap-and-redirects to 0x80001ffe had
                                        both lines present, worst 9 cycles, none reading
                                        them; 3 whose lines may have been evicted, worst
                                        50 cycles, within the larger bound; 101 fence.i
                                        restarts within their miss terms, worst 61 cycles
restart_straddle_fence         pass     72 fence.i restarts to 0x80001ffe within their
                                        miss terms, worst 98 cycles, each reading line
                                        0x80002000 once; 17 restarts to it from the uop
                                        cache, worst 5 cycles
uc_miss_restarts               pass     155 stretches compared, none miscounted: 38
                                        restarts to last_parcel with 1 event for 1 legacy
                                        entry and 1 with 2 for 2, 38 fusion-suppress
                                        refetches with 5 for 5, and the 78 restarts to
                                        loop_head and mid_window exact
=============================  =======  ==================================================

The uop-cache figures of the same run are given in the following table.

==============================  ============================  ==========================
test                            target                        measured
==============================  ============================  ==========================
hot_loop                        5.6 of 6 slots per cycle      6.000
hot_fuse_20                     5.6 of 6 slots per cycle      6.000
hot_fuse_24                     5.6 of 6 slots per cycle      6.000
hot_fuse_28                     5.6 of 6 slots per cycle      6.000
hot_wide_24                     5.6 of 6 slots per cycle      6.000
uc_two_ways                     5.6 of 6 slots per cycle      6.000
mispredict_latency_uop_cache    5 cycles or fewer             5, 38 redirects
hot_loop_lb                     5.6 of 6 slots per cycle      6.000
hot_loop_lb_legacy              5.6 of 6 slots per cycle      6.000
hot_loop_0 to hot_loop_16       5.6 of 6 slots per cycle      6.000 each
latency_uc_straddle             5 cycles or fewer             5, 40 redirects, all from
                                                              the uop cache
uc_cold_refill                  5.6 of 6 slots per cycle      6.000, loop head from the
                                                              uop cache from pass 2
uc_alt_end                      5.6 of 6 slots per cycle      6.000
uc_long_end                     5.6 of 6 slots per cycle      6.000
uc_bank_collide                 none                          6.000
uc_flip_target                  5 cycles or fewer             5, 139 redirects with the
                                                              branch not taken
uc_long_target                  5 cycles or fewer             5, 95 redirects
hot_straddle_50                 5.6 of 6 slots per cycle      6.000
hot_random_12 to hot_random_40  5.6 of 6 slots per cycle      6.000 each
hot_random_lb_27                5.6 of 6 slots per cycle      6.000
hot_random_lb_32                5.6 of 6 slots per cycle      6.000
hot_lb_wrap_carry               5.6 of 6 slots per cycle      6.000
hot_lb_half_25 to               5.6 of 6 slots per cycle      6.000 each
hot_lb_half_40
rom_target_latency_uc           5 cycles or fewer             5, 1,349 redirects
seq_target_latency_uc           5 cycles or fewer             5, 876 redirects
shape_restart_uop_cache         5 cycles or fewer             5, 2,358 redirects
shape_restart_quiet             5 cycles or fewer             5, 3,290 redirects
restart_uc_straddle             5 cycles or fewer             5, 1,649 redirects
restart_run_uop_cache           5 cycles or fewer             5, 590 redirects
hot_lb_long_73                  5.6 of 6 slots per cycle      6.000
hot_lb_long_200                 5.6 of 6 slots per cycle      6.000
hot_long_200                    5.6 of 6 slots per cycle      6.000
hot_lb_stack                    5.6 of 6 slots per cycle      6.000
hot_lb_long_105                 5.6 of 6 slots per cycle      6.000
hot_lb_long_90                  5.6 of 6 slots per cycle      6.000
hot_lb_sp_delta                 5.6 of 6 slots per cycle      6.000
hot_lb_csr                      5.6 of 6 slots per cycle      2.409, missed
hot_lb_nested                   5.6 of 6 slots per cycle      3.075, missed
hot_lb_rom, hot_rom             5.6 of 6 slots per cycle      2.565 each, missed
hot_lb_vsetvl                   5.6 of 6 slots per cycle      2.714, missed
==============================  ============================  ==========================

The hot-loop figures depend on the back-end model retiring every due FTQ
entry in one transfer. When it retired one entry per transfer, the full
FTQ held a three-window loop to one window per cycle (4.000 slots for
hot_loop).

The testbench also builds under Verilator 5.052 (``--binary --timing
--assert``). The runs there that follow were made by hand on earlier RTL
and were not repeated on the RTL measured above. Run there at seed 1 with
the uop cache connected,
uc_check_inval, uc_evict, uc_stale_hint, uc_inval_race, uc_cold_loop,
uc_fence_i_fill and uc_trim_bp2 reach their steered cases and pass.
uc_vtype_exit was run there and in the simulator at seeds 1 to 7 on the
same stimulus, with the same figures in both runs of a seed, and
latency_uc_straddle passed in the simulator at seeds 1 to 7
(doc/coverage.rst, section 3.1). uc_bank_collide, uc_long_end,
uc_flip_target, uc_jump_lost, uc_jump_lost_l0_off and hot_loop were run
there at seed 1 with the same figures as in the simulator, and
uc_jump_lost_l0_off fails there too. rom_target_latency was run there at
seed 1 with the C++ compiled at -O0 and gave the same figures and failures
as the simulator on the same RTL. uc_bank_collide, uc_long_end and
uc_flip_target passed in the simulator at seeds 1 to 7. The tests from
hot_loop_0 to inval_last_beat in the table of section 5.1 were also run
there at seed 1, with the flags of dv/coverage/coverage.mk and the C++ compiled at
-O0. All of them passed except uc_vtype_return and vsetvl_after, which
failed with the same errors as in the simulator on the RTL before the fill
rule for vsetvl and the tag rule for path switches. They were not run
there after those changes. The other tests were not run there.

5.3 Unit test of the decoders
-----------------------------

dv/unit/decode_ref drives the six decoder slots of ``flu_decode`` with
directed encodings (illegal forms of every length, HINTs, system, vector,
jumps and fetch faults on the first and second page) and 4,000 random
groups of one to six encodings biased towards legal opcodes, under random
back-pressure, and compares every decoded uop and its ``rom``,
``vec_crack``, ``vset``, ``ftq`` and ``entry_end`` flags with the
reference model. Every jal is predicted taken with its target, so no early
redirect is expected. It runs in ``make test`` on seeds 1 and 2.

5.4 Not yet covered
-------------------

The following cases have models or drivers in the testbench but no test
yet.

* The directed tests M1 and A18 of doc/protocol_model.rst. uc_evict
  covers A5 with the window already cached, not in decode, and the patch
  tests with the uop cache on cover A4, because every patched window is
  first fetched from a miss buffer. C3 is
  covered by uc_cold_loop only as far as the ports allow: the cycle of a
  fill commit is not visible there, so a commit that meets a delivery read
  of its window is made likely by 40 cold restarts, not steered.
* The invalidation of uc_inval_race is placed 2 to 13 cycles after the
  refetch transfer, which spans the legacy path up to the fill commit, but
  the commit cycle itself is not seen at the ports. The same holds for the
  fence.i of uc_fence_i_fill. uc_check_inval places the invalidation
  relative to the refetch transfer, from which the delivery check of the
  target follows in cycle 1, and so reaches the check cycle only if the
  design checks there.
* uc_jump_lost sends 17 of its 40 calls after the alias to the decoders at
  seed 1. The ports show neither why the other calls hit nor which rule of
  the delivery check made an entry miss. With the L0 BTB off
  (uc_jump_lost_l0_off), 28 of the 80 warm calls of the jump window came
  from the uop cache at seed 1 (``make top-tests``) once a predictor
  override of a younger entry no longer blocked the switch into the uop
  cache. Since the look-ahead lookups are staged, none does, and the test
  is a known failure whose cause was not analysed.
* A miss in the exact cycle in which the fill of its line installs (C1, C2,
  A9). The patch tests refetch the line while its burst is held and
  released, but the cycle of the miss is not steered, and a second install
  is seen only through the L2 request check and the stale code that would
  follow an invalidation that removed one copy.
* An invalidation in the exact cycle of a data read (A10). inval_fetch
  sweeps 24 cycles while the line is fetched ahead, without knowing the
  cycle of each read.
* A prefetch error checked by itself.
* A write of the stack-tracker disable bit in mid-run is followed by the
  back-end model only through the sync uop that the disable emits, so
  sp_disable places the write where the delta is not zero.

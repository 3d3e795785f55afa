.. ============================================================================
.. interface.rst
.. Ports, transfers and ordering rules of the front end
.. ============================================================================

====================
Fluela-IFU interface
====================

1 Design
========

Fluela-IFU is the instruction front end of one RV64GCV core. It takes
redirects, branch resolutions and retirements from the back end, reads
instruction lines from the L2 through an AXI4 read master, translates
through an external page-table walker and delivers up to six uops per cycle
to rename. The block has one clock domain. All ports are sampled and driven
on the rising edge of ``clk_i``, and no output depends combinationally on an
input.

The port types are declared in the package ``flu_pkg``. Fields of a packed
struct are listed here from the most significant bit down, as they are
declared. Widths are those of the shipped build. The formal build uses a
4-entry FTQ, 2-set by 2-way caches and 8-byte windows, which narrows the FTQ
pointer and offset fields, and is used only inside the proofs.

The package parameters that set port widths are given in the following
table.

==============  =====  ===================================================
parameter       value  use
==============  =====  ===================================================
RenameWidth     6      rename slots per cycle
FtqDepth        64     FTQ entries
WindowBytes     32     fetch window, 16 parcels of 2 bytes
VaWidth         48     virtual address bits
PaWidth         48     physical address bits
AsidWidth       16     ASID bits
PpnWidth        44     PPN field of satp and of a walker response
MissBuffers     8      miss buffers, one AXI ID each
AxiDataWidth    256    AXI read data bits
SpDeltaWidth    12     stack delta bits, signed
VsetTagWidth    3      vsetvl tag bits
CfgAddrWidth    12     configuration byte address bits
CfgDataWidth    32     configuration data bits
==============  =====  ===================================================

2 Ports
=======

2.1 Clock and reset
-------------------

The clock and reset inputs are listed below.

==========  ===  =====  =====================================================
port        dir  width  meaning
==========  ===  =====  =====================================================
clk_i       in   1      clock, 400 MHz
rst_ni      in   1      reset, active low, asserted asynchronously, released
                        through a two-stage synchronizer (section 6)
==========  ===  =====  =====================================================

2.2 Rename
----------

The rename port carries up to six uops per cycle with one ready for the
whole group.

==============  ===  =====================  ==========================================
port            dir  type                   meaning
==============  ===  =====================  ==========================================
rename_valid_o  out  logic [5:0]            valid slots, contiguous from slot 0
rename_uop_o    out  rename_uop_t [6]       uop of each slot (281 bits each)
rename_ready_i  in   logic                  the back end takes all valid slots
==============  ===  =====================  ==========================================

2.3 Back end
------------

The back end sends resolutions, retirements and redirects on three
channels.

================  ===  ==========  ============================================
port              dir  type        meaning
================  ===  ==========  ============================================
resolve_valid_i   in   logic       resolution valid
resolve_ready_o   out  logic       resolution accepted
resolve_i         in   resolve_t   mispredict or vtype return (107 bits)
retire_valid_i    in   logic       retire valid
retire_ready_o    out  logic       retire accepted
retire_ftq_i      in   ftq_ptr_t   youngest FTQ entry to retire (7 bits)
redirect_valid_i  in   logic       trap and redirect valid
redirect_ready_o  out  logic       trap and redirect accepted
redirect_i        in   redirect_t  kind, target and context (254 bits)
================  ===  ==========  ============================================

2.4 Page-table walker
---------------------

The walker port is a request channel and a response channel.

=================  ===  ===========  ============================================
port               dir  type         meaning
=================  ===  ===========  ============================================
walk_req_valid_o   out  logic        walk request valid
walk_req_ready_i   in   logic        walker accepts the request
walk_req_o         out  walk_req_t   virtual page and satp (100 bits)
walk_resp_valid_i  in   logic        walk response valid
walk_resp_ready_o  out  logic        response accepted
walk_resp_i        in   walk_resp_t  leaf PPN, size, permissions, faults (52 bits)
=================  ===  ===========  ============================================

2.5 AXI4 read master
--------------------

The L2 is read through the AXI4 AR and R channels. Write channels are not
present, and the AR attributes that do not appear below (lock, QoS, region,
user) are taken as zero by the interconnect. Fixed values do not change
between requests.

===============  ===  =====  ====================================================
port             dir  width  meaning
===============  ===  =====  ====================================================
axi_ar_valid_o   out  1      ARVALID
axi_ar_ready_i   in   1      ARREADY
axi_ar_addr_o    out  48     ARADDR, physical, 32-byte aligned (section 4.8)
axi_ar_id_o      out  3      ARID, the miss-buffer index
axi_ar_len_o     out  8      ARLEN, fixed 1 (two beats)
axi_ar_size_o    out  3      ARSIZE, fixed 5 (32 bytes per beat)
axi_ar_burst_o   out  2      ARBURST, fixed 2 (WRAP)
axi_ar_cache_o   out  4      ARCACHE, fixed 4'b0010 (normal, modifiable)
axi_ar_prot_o    out  3      ARPROT, fixed 3'b100 (instruction, secure,
                             unprivileged), because a line is shared by all
                             privilege levels
axi_r_valid_i    in   1      RVALID
axi_r_ready_o    out  1      RREADY, low while beats wait to be written
                             (section 4.8)
axi_r_data_i     in   256    RDATA, byte 0 of the beat in bits [7:0]
axi_r_id_i       in   3      RID
axi_r_resp_i     in   2      RRESP
axi_r_last_i     in   1      RLAST
===============  ===  =====  ====================================================

2.6 Line invalidate
-------------------

The line-invalidate input removes one physical line from the caches.

=============  ===  ===========  ======================================================
port           dir  type         meaning
=============  ===  ===========  ======================================================
inval_valid_i  in   logic        invalidation valid
inval_ready_o  out  logic        invalidation accepted
inval_line_i   in   line_addr_t  physical line address, bits [47:6] of the address
=============  ===  ===========  ======================================================

2.7 Configuration
-----------------

The configuration port reads and writes the registers of doc/registers.rst,
one access per cycle.

============  ===  =====  ========================================================
port          dir  width  meaning
============  ===  =====  ========================================================
cfg_valid_i   in   1      access valid
cfg_ready_o   out  1      access accepted
cfg_write_i   in   1      1 for a write, 0 for a read
cfg_addr_i    in   12     byte address of a 32-bit register, bits [1:0] zero
cfg_wdata_i   in   32     write data
cfg_rvalid_o  out  1      read data valid
cfg_rdata_o   out  32     read data
============  ===  =====  ========================================================

2.8 Events
----------

The event lines feed the core's performance counters.

=========  ===  =======  ==================================================
port       dir  type     meaning
=========  ===  =======  ==================================================
events_o   out  event_t  counts of this cycle (29 bits, section 3.6)
=========  ===  =======  ==================================================

3 Types
=======

3.1 Common types
----------------

The types below appear inside several port structs.

=============  =====  ===============================================================
type           bits   meaning
=============  =====  ===============================================================
ftq_ptr_t      7      FTQ pointer of ``wrap`` [6] and ``idx`` [5:0]. The wrap bit
                      toggles each time the index passes entry 63, so the older
                      of two live pointers is the one given by ``ftq_older``.
offset_t       5      signed parcel offset of an instruction's first parcel from
                      the start of its entry's window, 0 to 15. The value -1 marks
                      an instruction whose first parcel is the last parcel of the
                      previous window.
vtype_t        9      ``vill`` [8], ``vma`` [7], ``vta`` [6], ``vsew`` [5:3],
                      ``vlmul`` [2:0], with the encodings of the vtype CSR
vstate_t       13     ``unknown`` [12], ``tag`` [11:9], ``vtype`` [8:0]. While
                      ``unknown`` is set the vtype awaits the return of the vsetvl
                      named by ``tag`` and ``vtype`` is not used.
sp_delta_t     12     signed stack delta, the value that must be added to the
                      renamed sp register to give the architectural sp
satp_t         64     ``mode`` [63:60], ``asid`` [59:44], ``ppn`` [43:0], the layout
                      of the satp CSR. Modes are 0 (Bare), 8 (Sv39) and 9 (Sv48).
priv_e         2      0 (U), 1 (S), 3 (M)
cf_type_e      3      0 none, 1 branch, 2 jump, 3 call, 4 indirect, 5 indirect
                      call, 6 return. The decoders set it as doc/uop.rst,
                      section Control transfers, gives.
=============  =====  ===============================================================

3.2 rename_uop_t
----------------

A rename uop is the cached uop with the fields that the output stage adds.
The layout of ``uop`` and the value of each of its fields per instruction
are given in doc/uop.rst.

============  =========  ======  ===============================================================
field         bits       type    meaning
============  =========  ======  ===============================================================
uop           [281:162]  uop_t   class, operation, registers, immediate, offsets, fusion,
                                 crack index and count, ``last``, fault selection
ftq           [161:155]  7       FTQ entry of the instruction. A straddling instruction belongs
                                 to the entry of the window that holds its last parcel.
pc            [154:91]   64      address of the instruction, or of the first instruction of a
                                 fused pair, extended from bit 47. The extension is a sign
                                 extension under Sv39 and Sv48 and a zero extension under Bare
                                 and in M mode. The second instruction of a fused pair is at
                                 pc + 2 x (``offset2`` - ``offset``).
pred_taken    [90]       1       ``entry_end`` is set and the FTQ entry is predicted taken
pred_target   [89:26]    64      predicted next PC, meaningful only with ``pred_taken``
entry_end     [25]       1       the uop is the last uop of the instruction that ends its FTQ
                                 entry. A stack-pointer sync uop never carries it.
vstate        [24:12]    13      vtype state in force after the uop
sp_delta      [11:0]     12      stack delta in force after the uop
============  =========  ======  ===============================================================

3.3 resolve_t
-------------

A resolution is a mispredict (``RES_MISPREDICT``) or the vtype return of a
vsetvl (``RES_VTYPE``). Fields marked "mispredict" are ignored in a vtype
return.

==========  ========  =====  ====================================================================
field       bits      width  meaning
==========  ========  =====  ====================================================================
kind        [106]     1      0 ``RES_MISPREDICT``, 1 ``RES_VTYPE``
ftq         [105:99]  7      ``ftq`` of the resolved uop
offset      [98:94]   5      parcel offset of the resolved instruction, ``uop.offset`` or
                             ``uop.offset2`` when the control transfer is the second
                             instruction of a fused pair
len32       [93]      1      mispredict: ``uop.len32``, or ``uop.len32_2`` for the second
                             instruction of a fused pair. The FTQ cuts the entry at parcel
                             ``offset + len32`` (parcel 0 for offset -1).
cf          [92:90]   3      mispredict: ``uop.cf`` of the resolved uop
taken       [89]      1      mispredict: actual direction, 1 for a jump
target      [88:25]   64     mispredict: correct next PC, the transfer target when taken and
                             the address of the next instruction when not taken. Bit 0 is 0.
vstate      [24:12]   13     mispredict: ``vstate`` of the resolved uop. Vtype return: ``tag``
                             is the tag in the vsetvl uop's ``vstate`` and ``vtype`` is the
                             value the vsetvl produced. ``unknown`` is 0.
sp_delta    [11:0]    12     mispredict: ``sp_delta`` of the resolved uop
==========  ========  =====  ====================================================================

3.4 redirect_t
--------------

A trap-and-redirect transfer restarts fetch at ``target`` with a new
context. The fields are listed first and the kinds after them.

=================  =========  =====  ================================================================
field              bits       width  meaning
=================  =========  =====  ================================================================
kind               [253:251]  3      redirect kind, next table
target             [250:187]  64     PC at which fetch restarts, bit 0 is 0
ftq_valid          [186]      1      ``ftq`` and ``offset`` name the redirecting instruction
ftq                [185:179]  7      ``ftq`` of the redirecting instruction's uops
offset             [178:174]  5      ``uop.offset`` of the redirecting instruction
priv               [173:172]  2      privilege at ``target``
satp               [171:108]  64     satp in force at ``target``
single_step        [107]      1      debug single-step in force at ``target``
sfence_addr_valid  [106]      1      sfence.vma with rs1 not x0
sfence_addr        [105:42]   64     virtual address of the sfence.vma
sfence_asid_valid  [41]       1      sfence.vma with rs2 not x0
sfence_asid        [40:25]    16     ASID of the sfence.vma
vstate             [24:12]    13     vtype state at ``target`` (section 4.6)
sp_delta           [11:0]     12     stack delta at ``target`` (section 4.6)
=================  =========  =====  ================================================================

The kinds, the instruction that ``ftq`` and ``offset`` name and the work
that each kind adds to the flush are given below. The sfence fields are
used only by ``RDR_SFENCE_VMA``.

=====  ===================  ===========================================  ==========================================
value  kind                 redirecting instruction and target           added work
=====  ===================  ===========================================  ==========================================
0      RDR_TRAP             oldest unretired instruction, the trap       none
                            vector
1      RDR_XRET             the retired mret or sret, its epc            none
2      RDR_FENCE_I          the retired fence.i, the next instruction    I-cache, uop cache, fill buffer and loop
                                                                         buffer cleared, busy miss buffers killed
3      RDR_SFENCE_VMA       the retired sfence.vma, the next             matching ITLB entries flushed, uop cache
                            instruction                                  and fill buffer cleared, outstanding walk
                                                                         discarded
4      RDR_CSR_REFETCH      the retired CSR access, the next             none
                            instruction
5      RDR_FUSE_SUPPRESS    the faulting fused uop's first instruction,  the pair at ``target`` is decoded once
                            that instruction                             without fusion, and its entry bypasses
                                                                         the uop cache
6      RDR_REFETCH          oldest unretired instruction, that           none
                            instruction
7      reserved             not sent (asserted)
=====  ===================  ===========================================  ==========================================

3.5 Walker types
----------------

A walk request names one virtual page and the translation to use.

======  ========  =====  =========================================================
field   bits      width  meaning
======  ========  =====  =========================================================
vpn     [99:64]   36     virtual address bits [47:12]
satp    [63:0]    64     satp of the fetch, mode Sv39 or Sv48
======  ========  =====  =========================================================

The walker answers with the leaf it found.

============  ========  =====  ========================================================
field         bits      width  meaning
============  ========  =====  ========================================================
ppn           [51:8]    44     PPN of the leaf PTE
level         [7:6]     2      leaf size, 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB (Sv48)
x             [5]       1      PTE X bit
u             [4]       1      PTE U bit
g             [3]       1      PTE G bit
a             [2]       1      PTE A bit
page_fault    [1]       1      the walk found no valid leaf (section 4.7)
access_fault  [0]       1      a PTE read failed
============  ========  =====  ========================================================

3.6 event_t
-----------

Each event field counts occurrences in the current cycle. The cycle in
which an occurrence is counted is not fixed relative to the ports, so a
testbench compares totals.

==================  =======  =====  ===============================================================
field               bits     width  count
==================  =======  =====  ===============================================================
uops_uop_cache      [28:25]  4      uops transferred to rename this cycle that came from the uop
                                    cache
uops_decoder        [24:21]  4      uops transferred to rename that came from the decoders and the
                                    vector cracker
uops_rom            [20:17]  4      uops transferred to rename that came from the sequencer ROM
uops_loop           [16:13]  4      uops transferred to rename that were replayed by the loop buffer
rename_empty_slots  [12:10]  3      6 minus the number of valid slots in a cycle with
                                    ``rename_ready_i`` high, else 0
icache_miss         [9]      1      demand window fetch that missed in the I-cache
itlb_miss           [8]      1      walk request transferred
uop_cache_miss      [7]      1      FTQ entry delivered by the legacy path while uop-cache lookups
                                    were enabled
path_switch         [6]      1      delivery switched between the uop cache and the legacy path
tag_parity_error    [5]      1      I-cache tag parity error
data_parity_error   [4]      1      I-cache data parity error
bp1_override        [3]      1      main-BTB override in BP1
bp2_override        [2]      1      TAGE or indirect override in BP2
decode_redirect     [1]      1      early redirect from decode
backend_redirect    [0]      1      mispredict resolution or trap-and-redirect that took effect
==================  =======  =====  ===============================================================

A sync uop is counted with the source of the uop that follows it. The four
uop counts of a cycle add up to the number of uops transferred to rename in
that cycle, and they are given in the cycle after the transfer.
``path_switch`` is given in the cycle after the switch.

``uop_cache_miss`` counts each FTQ entry once, at its legacy fetch request,
which includes the request of a restart target, and it is given in the cycle
after that request transfers. A request for an entry that is later flushed
counts as well. A request that reads again the last parcel of an entry that
the uop cache delivered, for an instruction that straddles into the next
entry, is not counted. The legacy fetch that a restart sends while the uop
cache checks the target waits for that check. It is counted in the cycle after the
uop cache fails the target, or after another outcome leaves the target to the
legacy path (doc/ftq.rst, section 10.3), and not at all when the uop cache
serves the target. When two entries fall due in one cycle, as a target in
parcel 15 and its carried-in window do, the second is given in the next cycle
that carries no count of its own.

3.7 Configuration registers
---------------------------

The configuration registers, their addresses, fields and reset values are
given in doc/registers.rst. The disable bits reach the units as the struct
``cfg_t``.

4 Transfers
===========

4.1 Handshake
-------------

A channel transfers on a rising edge of ``clk_i`` at which its valid and
ready are both high. A sender that raises valid holds valid and the payload
unchanged until the transfer. The only exception is the rename group, which
a back-end redirect withdraws (section 4.2). No ready depends combinationally
on the valid of its channel.

``resolve_ready_o``, ``retire_ready_o``, ``redirect_ready_o`` and
``walk_resp_ready_o`` are high in all cycles outside reset.
``axi_r_ready_o``, ``inval_ready_o`` and ``cfg_ready_o`` can be low in any
cycle, and section 4.8 gives when ``axi_r_ready_o`` is low. All ready
outputs are low while the block is in reset (section 6).

4.2 Delivery to rename
----------------------

``rename_valid_o`` is one of 6'b000000, 6'b000001, 6'b000011 and so on up
to 6'b111111. Slot 0 holds the oldest uop, and program order runs upward
through the slots and on into the next group. A group transfers whole in a
cycle in which ``rename_ready_i`` and ``rename_valid_o[0]`` are high. The
back end cannot take part of a group. While ``rename_ready_i`` is low the
group holds its mask and uops.

A mispredict resolution or a trap-and-redirect is a back-end redirect. From
the cycle after its transfer, ``rename_valid_o`` shows only uops of the new
path, and the first uop of the new path has ``pc`` equal to the resolution's
or redirect's target. A group that transfers in the same cycle as the
redirect belongs to the old path and is discarded by the back end.

Between two back-end redirects, the instructions reaching rename follow the
final prediction. Each instruction is followed by the next sequential
instruction, or by the instruction at ``pred_target`` when ``pred_taken`` is
set on it. No instruction is lost or delivered twice. A straddling
instruction is delivered once, and a fused pair stands for its two
instructions. Two instructions are fused only within one decode group, so a
legal pair (doc/fusion.rst, section 2) can reach rename fused or as two
uops. Early redirects from decode are not visible at the ports. They
make sure that ``pred_taken`` appears only on control transfers and that
a jal (``cf`` of jump or call) or a predicted-taken branch always carries
its correct target. A false hit is corrected at most once for each fetch
of an instruction, so a stale prediction, such as one left by code that
was rewritten or by another address space at the same virtual address,
never keeps an instruction from rename.

The uops of an instruction are consecutive, and the last of them has
``uop.last`` set. The uops of one instruction can be split over two groups.
A store is one uop that the back end splits at dispatch. A sync uop
(``OP_SP_SYNC``) is inserted before an instruction that reads or writes sp
other than through the stack tracker, or whose adjustment would overflow the
delta. It carries the PC of the instruction that follows it, has ``last``
set and is not an instruction of the program. An absorbed
``addi sp, sp, imm`` is delivered as one ``OP_SP_ADJUST`` uop without
register operands so that it retires.

Vector crack sequences use temporary registers, ``RC_VEC`` with indices 32
to 39, and two internal ``CLS_VALU`` operations, the merge ``OP_VSEQ_MERGE``
(0x200) and the masked zeroing copy ``OP_VSEQ_ZERO`` (0x201), whose element
rules are given in doc/sequencer.rst.
The back end renames the temporaries like architectural registers. Their
values do not live past the instruction that writes them.

A fault uop (``CLS_FAULT``) stands for an instruction that cannot execute.
Its cause and tval selection are given in doc/uop.rst, sections Illegal
encodings and Fetch faults. No uop is delivered after a fault uop until the
next back-end redirect.

4.3 Resolution
--------------

The back end sends ``RES_MISPREDICT`` for a control-transfer uop whose
direction or target differs from ``pred_taken`` and ``pred_target``. It can
also send one for a correctly predicted uop, which costs a flush and nothing
else. The front end then cuts the uop's FTQ entry after that instruction,
frees the younger entries, clears all stages and the uop queue, repairs the
predictor history and return stack from the entry's checkpoint, restores
``vstate`` and ``sp_delta`` and fetches from ``target``.

The back end sends ``RES_VTYPE`` once for each vsetvl when it executes. The
return does not redirect. The front end keeps it until no live uop or FTQ
entry carries its tag (section 4.6).

The back end must keep to the following rules, and a resolution that breaks
the first or second is asserted.

* A resolution names an FTQ entry that is live, that is, allocated and
  neither retired nor freed by a flush.
* No resolution names a uop younger than a back-end redirect that the back
  end has already sent. A later resolution of an older uop is allowed and
  restarts fetch again from that uop.
* A uop resolves before the FTQ entry that holds it retires.

4.4 Retire
----------

``retire_ftq_i`` names the youngest FTQ entry all of whose instructions have
retired. That entry and all older live entries retire in the same transfer
and train the predictor. The named entry must be live and younger than the
entry of the previous retire (asserted).

A rename uop does not mark the end of its entry, so the back end can name an
entry once it has retired a uop of a younger entry. An entry whose window
holds only the first half of a straddling instruction has no uops and
retires with the next entry named.

4.5 Trap and redirect
---------------------

A trap-and-redirect is taken at the retirement point. For
``RDR_TRAP``, ``RDR_FUSE_SUPPRESS`` and ``RDR_REFETCH`` the redirecting
instruction is the oldest that has not retired. For the other kinds it is
the youngest retired instruction. The FTQ entries older than the
redirecting instruction's entry must have retired, in an earlier cycle or
through the retire port in the same cycle (asserted). The one exception is
the entry just before a redirecting instruction with offset -1, which can
hold only that instruction's first half and then has no uop to retire. It
is freed with the unretired entries. When the redirecting
instruction has itself retired, its entry can be retired as well. The
entries that have not retired are freed without training, and all stages,
the uop queue and the loop buffer are cleared. A redirecting entry retired
with ``RDR_TRAP``, ``RDR_FENCE_I`` or ``RDR_SFENCE_VMA`` is not trained.

``ftq_valid`` is 0 when the redirect names no delivered instruction, as for
the first redirect after reset or an interrupt taken while the back end
holds no uop. All live entries are then freed without training.

``priv``, ``satp`` and ``single_step`` are taken at each transfer and hold
until the next one. An ASID change is a redirect with a new ``satp.asid``
and needs no flush of the ITLB or the uop cache, whose tags hold the ASID.
In M mode, or with ``satp.mode`` Bare, the target is a physical address and
no walk is made. While ``single_step`` is set, fusion, uop-cache lookups and
the loop buffer are off.

A target is non-canonical when bits [63:38] are not all equal under Sv39,
bits [63:47] are not all equal under Sv48, or bits [63:48] are not zero in
M mode and Bare, where the address is physical and the physical address
space has 48 bits. Such a target gives one fault uop, an instruction page
fault under Sv39 and Sv48 and an instruction access fault otherwise. Its
``pc`` holds bits [47:0] of the target extended as in section 3.2, which is
not the target, so the back end takes epc and tval from the target it
sent. The same holds for a mispredict target.

Sequential fetch can also run into the non-canonical range, past address
2^38 - 1 under Sv39, 2^47 - 1 under Sv48 and 2^48 - 1 in M mode and Bare.
The first instruction past that address then gives the same fault uop. A
32-bit instruction whose second half lies past it gives the fault uop with
``tval_sel`` ``TVAL_NEXT_PAGE`` and offset -1 (doc/uop.rst, section 12),
and its ``pc`` is its own address. Otherwise the ``pc`` of the fault uop
holds bits [47:0] of the faulting address extended as in section 3.2,
which under Sv48 and without translation is not that address, so the back
end takes epc and tval as the address that follows the previous
instruction.

4.6 Stack delta and vtype at a restart
--------------------------------------

A restart must resume with the stack delta and vtype that match the
architectural state at its target.

* A mispredict resolution echoes ``vstate`` and ``sp_delta`` of the
  mispredicted uop.
* A trap-and-redirect of any kind echoes the stack delta and vtype in force
  after the last retired uop. For a trap or refetch that restarts an
  instruction, this is the state before that instruction, so an interrupted
  ``addi sp, sp, imm`` is applied once when it runs again. The vsetvl that
  set this vtype has retired, so ``vstate.unknown`` is 0 and ``vtype`` holds
  the value.
* A sync uop retires separately, before the instruction that it precedes. A
  fault on that instruction leaves the sync uop retired, and the echoed
  delta is the one after the sync uop.
* The first redirect after reset carries ``sp_delta`` = 0.

A vsetvl makes the vtype unknown. Its uop, and the later uops up to the
next vtype setter or the arrival of its return, carry ``vstate.unknown`` = 1
with the tag that the sequencer gave that vsetvl. The next vector
instruction waits in decode until the return arrives. A return is applied to
the speculative vtype only if its vsetvl is still the youngest vtype setter
decoded. A uop is live while its FTQ entry is live. Until its return
arrives, a tag is live while a live uop or FTQ entry carries it unknown.
After the return, it is live only while a live control-transfer uop, or a
live FTQ entry that the uop cache delivered under that state, carries it
unknown, because only these can be named by a mispredict. A return,
applied or not, is kept while its tag is live. A restored unknown state
whose return is kept resolves at once to the kept vtype, and otherwise
waits for the return. The sequencer has eight tags and stalls decode at a
vsetvl while all eight are live. Because the returns of delivered vsetvls
free every tag that only non-control uops and entry checkpoints carry, a
vsetvl never waits for a tag that only the retire of its own entry, or of
the entry before it, can free.

These rules hold for uops from both paths. The uop cache delivers scalar
windows while the vtype is unknown, and their uops carry the tag of the
vsetvl until its return arrives. A mispredict that echoes an unknown
``vstate`` therefore always names the vsetvl that produced it, and the
front end resolves it with that vsetvl's return, kept or still to come.

4.7 Walker
----------

The front end makes one walk at a time. After a request transfers,
``walk_req_valid_o`` stays low until the response transfers, and the next
request can be valid in the cycle after that. Walks come only from demand
fetches that miss in the ITLB, and the prefetcher does not walk.
``walk_req_o.satp`` is the satp of the context that made the fetch. When
a restart has changed satp by the time the response arrives, the response
installs nothing and faults no fetch, and a fetch of the new context that
waits on the same page walks again.

The walker returns exactly one response per request, in any later cycle. A
response without an outstanding request is a protocol violation and is
asserted. The walker reports ``page_fault`` for an invalid or reserved PTE,
a misaligned superpage or a leaf level that the mode does not allow, and
``access_fault`` when a PTE read fails. At most one of the two is set, and
the other response fields are then ignored.

The front end checks a successful leaf as follows. X clear, U clear at
privilege U, U set at privilege S, or A clear gives an instruction page
fault. A PPN with any of bits [43:36] set lies beyond the 48-bit physical
space and gives an instruction access fault. A leaf that fails the walk, the
X, the A or the PPN check is not kept in the ITLB. A leaf whose U bit does not
allow the privilege is kept, and gives the fault at each lookup at that
privilege until an sfence.vma removes it, so software that changes such a PTE
runs sfence.vma, as the privileged architecture requires. The fault uop goes
to the first instruction that the fetch delivers from the page, or to a
straddling instruction whose second half lies on the page. A 2 MiB or 1 GiB leaf is kept as one entry, and a 512 GiB
leaf is kept as the 1 GiB region that holds the requested page.

A response that arrives after an ``RDR_SFENCE_VMA`` transfer that followed
its request is accepted and discarded. Any other response is kept in the
ITLB, even when the fetch that asked for it has been flushed.

4.8 AXI4 reads
--------------

A miss buffer reads one 64-byte line as a WRAP burst of two 32-byte beats.
``axi_ar_addr_o`` bits [47:6] are the line and bit 5 selects the half that
holds the missing window, so the beat carrying that half comes first. Bits
[4:0] are zero. The prefetcher issues requests of the same form.

``axi_r_ready_o`` is low outside reset only after a beat has transferred in
a cycle in which the I-cache read its arrays for a redirect, and it is high
again in the cycle after the first cycle without such a read. The L2 holds
a beat that is not taken, as section 4.1 requires.

An ID is used again only after the beat with RLAST of its previous burst.
Up to eight bursts are outstanding. The L2 can complete bursts of different IDs in any order,
and beats of different IDs can interleave. The two beats of one burst
arrive in order, with ``axi_r_last_i`` on the second. A beat whose ID has no
outstanding burst, a third beat, or RLAST on a first beat is a protocol
violation and is asserted. The L2 must return, for a request issued in or
after the cycle in which an invalidation of its line was accepted, data no
older than the write that caused the invalidation.

A line is requested once while its miss buffer is busy. A second burst of
the same line is outstanding only when an invalidation or a fence.i killed
the first. Only a buffer whose read transferred on the AR channel no later
than the cycle in which the invalidation or the fence.i transferred is
killed. It still takes both beats of its burst, discards them and then
becomes free.

RRESP values 0 (OKAY) and 1 (EXOKAY) return data. Value 2 (SLVERR) or 3
(DECERR) on either beat keeps the line out of the I-cache, and a fetch
waiting for the line gets an instruction access-fault uop. A prefetched line
with an error raises no fault, and a later fetch of the line makes a new
request.

Fetch and prefetch are speculative, so a request can name any physical
address, including one outside memory, on a predicted path that later
proves wrong (a predicted target of zero, for example). The L2 answers such
a request with DECERR. The access-fault uop that results is flushed with
the wrong path, like every other uop of that path.

A parity error is not reported to the back end. A data parity error on a
hit invalidates the line, which is then read again from the L2. A tag
parity error invalidates that way, and the access is handled as a miss.
Both invalidations clear the uop-cache ways that refer to the line.

4.9 Line invalidation
---------------------

An invalidation names a physical line, which need not be present. From the
cycle after the transfer, no fetch returns the line's old bytes. A busy
miss buffer for the line whose read has transferred is killed, and a fetch
waiting on it makes a new request. A read of the line that has not
transferred returns the new bytes (section 4.8), so it is never sent twice.

The uop cache reads a window in cycle 1 of its path, which for a back-end
redirect in cycle R is cycle R + 1. After a line-invalidate transfer in
cycle T, no uop-cache read in cycle T + 1 or later returns uops decoded from
the line, including windows that used the line for a carried half. A read
in cycle T or earlier can return them (order free). A fill eviction or a
parity invalidation clears an I-cache way in a cycle E (doc/fetch.rst,
section 7.1), and no uop-cache read in cycle E or later returns uops
decoded from that way's line. For the target of a back-end redirect in
cycle R, whose line is invalidated by a transfer in cycle T, this gives the
outcomes of the following table.

=======================================  ==================================================
invalidation transfer                    target of the redirect
=======================================  ==================================================
T = R or earlier                         delivered by the legacy path, because the uop
                                         cache misses
T from R + 1 up to the cycle in which    delivered by the legacy path, because the trim
the target's first uops leave the trim   stage fails the target on any line-invalidate
stage (cycle 4 with the queue ready),    transfer or I-cache broadcast while the target
that cycle included                      is active
later                                    delivered by the path that read it
=======================================  ==================================================

A window read before the transfer can still be delivered, and uops already
past the fetch stage are kept, because the invalidation orders fetches and
does not flush the pipeline. A loop-buffer replay consists of such uops, so
an invalidation does not end it. A replay of old code ends at a fence.i or
at any other exit of doc/uop_queue.rst.

4.10 Configuration access
-------------------------

An access with ``cfg_write_i`` high writes ``cfg_wdata_i`` to the register
at ``cfg_addr_i``. An access with ``cfg_write_i`` low is a read, and its data
appears on ``cfg_rdata_o`` with ``cfg_rvalid_o`` high in the cycle after the
transfer. ``cfg_rvalid_o`` is high for one cycle per read and has no ready.
A read in the cycle after a write returns the written value. Unmapped
addresses and reserved bits behave as doc/registers.rst states.

A write takes effect in the units from the cycle after its transfer. Each
mechanism switches at an FTQ-entry boundary, so one entry is predicted and
delivered under one value of each bit.

4.11 Second ITLB port
---------------------

The ITLB has two lookup ports. Port 0 translates demand fetches and alone
starts walks (section 4.7). Port 1 translates the next window of a
straddling restart and, when that is not needed, the prefetcher's
addresses. It never starts a walk. A port 1 lookup gives a translation, a
fault, or a miss. The only faults it can give are an instruction page
fault for a U-bit mismatch and for an Sv39 address whose bits [47:38] are
not all equal, because leaves that fail the other checks of section 4.7 are
never kept in the ITLB, and the fault of the first page past the
non-canonical range of section 4.5. A straddle reaches that page only from
the page below it, so port 1 gives an instruction page fault for the page
at 2^47 under translation and an instruction access fault for page 0
without it. Under Sv39 the first page past the range, at 2^38, already
fails the check of bits [47:38]. A prefetch of either page is dropped.

A straddling restart is a restart request whose target is the last parcel
of a window. When that parcel opens a 32-bit instruction and the next
window lies on the next page, the second half is translated through port 1.
The uops that rename receives for that instruction are given in the
following table. In every row the instruction is the first of the new path.

=============================  =======================================================================
port 1 result for the next     uops at rename
page
=============================  =======================================================================
translation, line present      the instruction's own uops, with the second half read beside the first
fault                          one fault uop (doc/uop.rst, section 12): ``cls`` ``CLS_FAULT``, ``op``
                               ``OP_FAULT_FETCH_PAGE``, ``tval_sel`` ``TVAL_NEXT_PAGE``, ``len32`` 1,
                               ``offset`` -1, ``ftq`` the entry of the next window, ``pc`` the target
miss, or the line or port not  the instruction waits for the window of the next FTQ entry, which fetch
available                      translates through port 0 and walks on a miss. It is then delivered
                               with its own uops, or as the fault uop above, with ``op``
                               ``OP_FAULT_FETCH_PAGE`` or ``OP_FAULT_FETCH_ACCESS`` as the walk or the
                               leaf check of section 4.7 gives.
=============================  =======================================================================

The fault uop is the same whichever row produced it, except that the last
row can also give an access fault, and it arrives later. No uop follows it
until the next back-end redirect. The uop belongs to the entry of the next
window. The restart's own entry holds only the first half, has no uops and
retires with the next entry named (section 4.4). The back end raises
the fault when the uop is the oldest: an instruction page fault or an
instruction access fault by ``op``, with the uop's ``pc`` as the exception
PC and the first address of the next page as tval, and sends
``RDR_TRAP`` naming the uop's ``ftq`` and offset -1.

A prefetch address that misses or faults on port 1 is dropped. The
prefetcher makes no walk request, gives no uop and no fault, and counts in
no event. It reads from the L2 only lines of pages that translate without
a fault, and a read error on such a line raises nothing (section 4.8). The
back end therefore never sees a prefetch. A fault of a prefetched page is
raised only when a demand fetch reaches the page and delivers the fault
uop of section 4.7.

4.12 Privilege of system instructions
-------------------------------------

Decode applies the static privilege rules of the privileged architecture,
which need only the encoding and the current privilege. The privilege is
``priv`` of the last trap-and-redirect transfer (section 4.5). An
instruction that fails one of these rules is delivered as one
illegal-instruction fault uop, exactly as an encoding that doc/uop.rst,
section 7, does not list: ``cls`` ``CLS_FAULT``, ``op``
``OP_FAULT_ILLEGAL``, ``tval_sel`` ``TVAL_ENCODING``, ``imm`` the
encoding, ``crack_cnt`` 1 and ``last`` 1. It goes to no ROM sequence and
ends no entry. The rules are listed in the following table, where the
CSR number is inst[31:20].

==========================================  ============================
instruction                                 illegal at privilege
==========================================  ============================
mret                                        S, U
sret                                        U
wfi                                         U
sfence.vma                                  U
CSR access, CSR number bits [9:8] = 01      U
CSR access, CSR number bits [9:8] = 10, 11  S, U
CSR write, CSR number bits [11:10] = 11     M, S, U
==========================================  ============================

A CSR access writes the CSR when it is csrrw or csrrwi, whatever rd and
rs1 are, or csrrs, csrrc, csrrsi or csrrci with inst[19:15] not 0. csrrs
and csrrc with rs1 x0, and csrrsi and csrrci with a zero immediate, only
read, so they are legal on a read-only CSR at a privilege that may read
it. ecall, ebreak and c.ebreak are legal at every privilege.

The back end checks every other condition under which the privileged
architecture makes these instructions illegal, because each depends on
state that the front end does not hold. The division is given in the
following table.

=============================================  =================  =========
condition                                      example            checked by
=============================================  =================  =========
privilege below the instruction's, table       mret at S          decode
above
write to a CSR with number bits [11:10] = 11   csrw cycle, x1     decode
sret at S with ``mstatus`` TSR set             sret at S          back end
wfi at S with ``mstatus`` TW set               wfi at S           back end
sfence.vma at S with ``mstatus`` TVM set       sfence.vma at S    back end
satp access at S with ``mstatus`` TVM set      csrr satp at S     back end
counter read disabled by ``mcounteren`` or     rdcycle at U       back end
``scounteren``
fcsr, frm or fflags with ``mstatus`` FS off    frflags            back end
vector CSR with ``mstatus`` VS off             csrr vl            back end
CSR that does not exist, hypervisor CSRs at M  csrr 0x600 at M    back end
included
debug-mode CSR (0x7B0 to 0x7BF) outside        csrr dpc at M      back end
debug mode
=============================================  =================  =========

An instruction that passes decode reaches rename as the ROM sequence of
doc/sequencer.rst, section 4. The uops of the sequences concerned are
given in the following table. Both uops of a pair carry the instruction's
``pc``, ``ftq``, ``offset`` and ``len32``, ``cls`` ``CLS_SYSTEM``,
``crack_cnt`` 2 and ``tval_sel`` ``TVAL_ZERO``. The first has
``crack_idx`` 0, ``last`` 0, no register operands and the ``imm`` shown.
The second has ``crack_idx`` 1, ``last`` 1 and the decoded fields of
doc/uop.rst, section 7.

=====================  ==========================  ==========================================
instruction            first uop                   second uop
=====================  ==========================  ==========================================
csrrw .. csrrci        ``OP_DRAIN``, imm 0         ``OP_CSRRW`` .. ``OP_CSRRCI``, ``dst`` rd,
                                                   ``src[0]`` rs1 for the register forms,
                                                   ``imm`` CSR number and rs1 or zimm
mret, sret, wfi        ``OP_DRAIN``, imm 0         ``OP_MRET``, ``OP_SRET``, ``OP_WFI``, no
                                                   registers, ``imm`` 0
ecall, ebreak,         ``OP_DRAIN``, imm 0         ``OP_ECALL``, ``OP_EBREAK``, no registers,
c.ebreak                                           ``imm`` 0
sfence.vma             ``OP_FENCE``, imm 0x0FF     ``OP_SFENCE_VMA``, ``src[0]`` rs1, ``src[1]``
                                                   rs2
=====================  ==========================  ==========================================

A register named x0 reads as ``RC_NONE``, so a CSR access with rd x0 has no
``dst``, and the uops of a pair do not hold the encoding. A back end that
writes the encoding into tval when it raises one of its own
illegal-instruction exceptions must rebuild it from ``op``, the register
fields and ``imm``, or keep it itself. When the CSR access names sp, a sync
uop can come before the pair (doc/sp_tracker.rst).

The back end raises its exceptions at the second uop of the pair, from the
state in force when that uop executes. Because ``OP_DRAIN`` and
``OP_FENCE`` wait for every older uop, the exception is precise. The back
end sends ``RDR_TRAP`` naming the pair's ``ftq`` and ``offset``, and the
echoed ``vstate`` and ``sp_delta`` are those after the last retired uop
(section 4.6). The front end goes on delivering the uops after the pair
until that redirect, and the back end discards them. An instruction that
the back end finds legal ends with ``RDR_XRET``, ``RDR_SFENCE_VMA``,
``RDR_CSR_REFETCH`` or no redirect, as section 3.4 gives. ecall and ebreak
always raise their own exceptions in the back end.

The privilege changes only with a trap-and-redirect transfer, which clears
every stage, so every uop delivered after it was decoded at the new
privilege. The uop cache holds the privilege in each tag and hits only at
the privilege of the lookup (doc/uop_cache.rst, section 3). A cached window
must therefore be tagged with the privilege at which it was decoded. The
fill former keeps the context of the cycle in which the sequencer hands
over a group and tags the group's chunks with it, also when a transfer
that changes the privilege comes in the next cycle, while the chunks are
formed. Such a window is committed under the privilege at which it was
decoded and never hits at the new one (doc/uop_cache.rst, section 9.3).

5 Requests that meet
====================

The outcome where two requests meet on one entry, line, buffer or register
is given in the following table. Where the table says the order is free,
either outcome is correct and a testbench must accept both.

======================================  ===============================================================
case                                    outcome
======================================  ===============================================================
resolution and trap-and-redirect in     Both transfer. The redirect takes effect and a mispredict
one cycle                               resolution is discarded, because its uop is younger than the
                                        redirecting instruction. It is not trained and raises no event.
                                        A vtype return is kept as section 4.6 states. A return of a
                                        vsetvl younger than the redirecting entry has no effect, because
                                        the flush frees its tag.
resolution for an entry already         Protocol violation, asserted. The resolution is ignored.
flushed or retired
resolution of an older uop after a      Allowed. Fetch restarts again from the older uop.
younger mispredict
retire and trap-and-redirect in one     Both transfer. The retire is applied first, then the redirect
cycle                                   frees the entries that have not retired. A retire that names an
                                        entry younger than the redirecting one is a protocol violation.
retire and resolution in one cycle      Both transfer and act independently. The resolution must not
                                        name an entry retired in that cycle.
line invalidation against a fetch of    A fetch that reads the line in the cycle of the transfer or
the line                                earlier can deliver the old bytes (order free). Reads from the
                                        next cycle miss and refetch from the L2.
line invalidation against a miss of     The busy miss buffer is killed, its burst drains and is
the line                                discarded, and the waiting fetch makes a new request.
line invalidation against a uop-cache   Uop-cache ways that refer to the line's I-cache way are cleared
fill of the line                        in the cycle after the way is invalidated (section 4.9). Windows
                                        in flight and a fill buffer that refer to it are dropped and do
                                        not commit.
line fill and uop-cache fill of the     Windows taken from a miss buffer before the line is installed
same line                               are delivered but never enter the uop cache. Only windows read
                                        from an installed I-cache way are filled. An install that
                                        evicts a way clears the uop-cache ways that refer to it.
fence.i during a fill                   All busy miss buffers are killed and drain. The I-cache, the
                                        uop cache, the fill buffer and the loop buffer are cleared.
                                        Fetch at the target makes new requests, so its bytes come from
                                        bursts requested after the fence.i transfer.
line invalidation and fence.i in one    Same outcome as the fence.i alone.
cycle
sfence.vma during a walk                The outstanding response is accepted when it arrives and
                                        discarded. The fetch at the target walks again after it.
ASID change with uop-cache entries of   No flush. Entries of one ASID do not hit for another, except
another ASID                            entries with the global bit set.
configuration write against a lookup    FTQ entries allocated after the cycle of the transfer use the
                                        new value throughout. An entry allocated earlier uses either
                                        value for each mechanism (order free), but one value only.
                                        A disabled uop cache still processes invalidations.
configuration read and write            One access per cycle, so they do not meet. A read after a write
                                        returns the written value.
======================================  ===============================================================

6 Reset
=======

``rst_ni`` is asserted asynchronously. Its release passes a two-stage
synchronizer, so the block leaves reset at the second rising edge of
``clk_i`` after ``rst_ni`` rises. The block is in reset from the assertion
of ``rst_ni`` to that edge. In reset all valid and ready outputs are low,
``cfg_rvalid_o`` is low, ``events_o`` is zero and no port accepts a transfer.

A reset of the block has the following effects.

* All FTQ entries are free.
* The predictor tables are cleared by a sweep that starts when reset ends.
  The predictor predicts sequential fetch until the sweep ends (doc/bpu.rst
  gives its length). The sweep delays no retire, allocation or restart.
  Of the entries that retire during it, only those that find room in the
  predictor's update buffer (doc/bpu.rst) train the tables.
* The ITLB, the I-cache and the uop cache hold no valid entry, the miss
  buffers are free, and the fill buffer, the fetch buffer, the uop queue
  and the loop buffer are empty.
* The configuration registers take their reset values.
* Outstanding walks and bursts are forgotten.

After reset the block is idle. It makes no request until the first
trap-and-redirect transfer gives it a PC, privilege, satp, single-step,
vstate and stack delta. Configuration accesses and invalidations can be
accepted before that redirect. A resolution or retire before it is a
protocol violation.

The walker and the L2 port are reset with the block. Whenever the block is
reset they drop all requests and responses that belong to it. A walk
response or an R beat that arrives without an outstanding request is a
protocol violation and is asserted. The back end also discards the uops it
holds from the front end and sends the first redirect with ``ftq_valid`` =
0.

7 Latency and throughput
========================

Latency is counted from cycle 0, the cycle in which a mispredict resolution
or trap-and-redirect transfers. With ``rename_ready_i`` high and no further
redirect, the first uop of the new path is valid in slot 0 no later than in
the cycle given in the following table. The last two rows apply when fewer
than three FTQ entries are free in cycle 0, and A is the cycle in which the
target's entry is allocated, given at the end of this section.

========================================================  =====
target                                                    cycle
========================================================  =====
window hits in the uop cache under the current ASID,      5
privilege, translation mode and vtype, single-step off
window hits in the ITLB and the I-cache, including a      9
first instruction that straddles two windows
as the first row, fewer than three FTQ entries free       A + 5
as the second row, fewer than three FTQ entries free      A + 8
========================================================  =====

Whatever the target hits or misses, the first uop of the new path, or the
fault uop that replaces it, is valid at rename no later than cycle 12. An
ITLB miss adds W + 4 cycles, where W is the number of cycles from the walk
request transfer to the walk response. An I-cache miss adds L + 5 cycles,
where L is the number of cycles from the first cycle in which
``axi_ar_valid_o`` is high for the target's line to the second R beat of
the burst that installs it. A burst of the line that an invalidation or
fence.i killed installs nothing. A miss that finds all eight miss buffers
busy also adds the cycles from cycle 1 to the last R beat of the burst that
frees one, and cycles in which ``axi_ar_valid_o`` is high for another line
before the target's read are added as well. A miss waits to send its read
address while fills of other lines, alone or beside a line held for the
restart (doc/fetch.rst, section 4), hold every way of its set, or of the
set of a miss buffer with a lower ID that waits as well (formal chapter,
section 1). It adds the cycles by which the first cycle with
``axi_ar_valid_o`` high for the target's line comes after cycle 4. The wait
ends no earlier than the second cycle after an R beat with ``axi_r_last_i``
high of a burst that holds one of those ways, and another waiting miss
buffer can take the freed way first, so the L2 sets its length and it has
no bound at the ports. The wait arises at the reduced sizes of the formal
build, with two ways a set. In the shipped build, fills that hold all eight
ways of a set occupy all eight miss buffers, the case above. A held line
never lies in the target's set, and seven fills of another set occupy all
the buffers but the target's, so a held line adds no wait there.

The bound holds with ``rename_ready_i`` high, no further redirect, no
invalidation or fence.i of the target line and no vtype return awaited by
the first instruction. Both bounds apply to resolutions and to
trap-and-redirects, and fills and misses of other lines in progress do not
add to them. A fill of another line whose read address is first valid at
``axi_ar_valid_o`` in cycle 1 or later never evicts the target's line, or
the second line of a straddling target, before a restart that hits in the
ITLB has read it. A fill whose read address was valid in cycle 0 or earlier
chose its victim before the transfer and can have evicted one of those
lines, which then misses, and the miss terms above apply. An invalidation
of another line or an sfence.vma that the I-cache takes in cycle 0 makes it
issue the target's read again, which adds 2 cycles. An sfence.vma always
comes with its own restart, so its restart pays them. Together, the sfence.vma and invalidations of other lines add at
most 2 cycles to its restart. The second half of a straddling target is
read with the target, also when that read is issued again. A write of
CFG_DISABLE that changes ``sp_tracker_off`` costs one cycle at the first
FTQ entry that the stack tracker starts after it (doc/sp_tracker.rst,
section 7). Of the restarts, only the first whose first uop reaches rename
three or more cycles after the write transfer can pay that cycle, and it
then takes 1 cycle more. The formal chapter (section 9.3) gives which parts
of the bound are proved.

A restart needs three free FTQ entries, one for the target's entry and two
for the entries that the predictor can allocate with it. After a
mispredict resolution the entries in use are the unretired entries up to
the resolved one and the retired entries not yet freed. After a
trap-and-redirect only the retired entries not yet freed are in use.
Retired entries are freed in order. Those of a retire transfer in cycle r
are free from cycle r + 2 when none of them and no older retired entry
still waits to train the predictor. An entry trains the predictor when it
holds a predicted control transfer or a branch that the decoders found, or
when a resolution or an early redirect from decode cut it. Such an entry
takes one cycle of its own before it and the entries after it are freed,
and more while the predictor's update buffer is full. A restart that finds
fewer than three entries free in cycle 0 waits. The predictor allocates the
target's entry in cycle A, which is the first cycle from cycle 1 on with
three entries free, or the cycle after it when the full update buffer takes
that cycle for training. The I-cache bound then counts from the cycle
before the allocation, and a target held in the uop cache starts its
uop-cache requests in the cycle after it. At the ports, A is cycle r + 2 or
r + 3 for the retire transfer in cycle r that leaves three entries free
when no retired entry waits to train the predictor, and later otherwise.

The throughput targets are measured at the rename port with
``rename_ready_i`` always high. They are listed below.

===============================================================  ===============================
workload                                                         target
===============================================================  ===============================
hot loop held in the uop cache, one taken branch every 12 or     5.6 or more of 6 slots filled
more instructions, loop buffer off, measured over 20,000         per cycle
cycles
mixed-length straight-line code that hits in the I-cache, uop    4.5 or more instructions per
cache and loop buffer off                                        cycle, a fused pair counting
                                                                 as two
===============================================================  ===============================

.. ============================================================================
.. registers.rst
.. Configuration register map of the front end
.. ============================================================================

=======================
Configuration registers
=======================

1 Design
========

``flu_csr`` holds the configuration registers of the front end and drives
``cfg_o`` (``cfg_t``) to every unit. Registers are 32 bits wide at
word-aligned 12-bit addresses. Software sees them through the register port
of the top, and the C header ``include/flu_regs.h`` gives the same addresses
and field masks.

A write changes ``cfg_o`` from the next cycle. Each unit applies a change at
its own next FTQ-entry boundary, so a disable bit never splits an entry
between two settings. A disabled uop cache still processes invalidations.

2 Register port
===============

The port takes one access per cycle. A transfer happens in a cycle in which
``cfg_valid_i`` and ``cfg_ready_o`` are both high. ``cfg_ready_o`` is low
while the block is in reset and in the first cycle after it, and high from
the second. The read data of an accepted read is valid with
``cfg_rvalid_o`` for exactly one cycle, in the cycle after the transfer.
Writes to read-only or unused
addresses are ignored, and reads of unused addresses return 0. The signals
are listed in the following table.

==============  ====  =====  ==============================================
signal          dir   bits   function
==============  ====  =====  ==============================================
cfg_valid_i     in    1      access request
cfg_ready_o     out   1      access accepted when high with cfg_valid_i
cfg_write_i     in    1      1 for a write, 0 for a read
cfg_addr_i      in    12     byte address
cfg_wdata_i     in    32     write data
cfg_rvalid_o    out   1      read data valid, one cycle after the read
cfg_rdata_o     out   32     read data
==============  ====  =====  ==============================================

3 Register map
==============

The registers are listed in the following table. Reset values apply after
every reset of the block.

=======  ==================  ======  ===========  ===========================
address  name                access  reset        content
=======  ==================  ======  ===========  ===========================
0x000    CFG_DISABLE         RW      0x00000000   mechanism disable bits
0x004    CFG_FUSE_DISABLE    RW      0x00000000   fusion disable per pair
0x008    CFG_STATUS          RO      see 4.3      front-end status
0x00C    CFG_ID              RO      0x464C5501   block identifier
=======  ==================  ======  ===========  ===========================

4 Fields
========

4.1 CFG_DISABLE
---------------

A set bit turns the named mechanism off. Bits 31:9 read as 0 and ignore
writes. The fields are listed in the following table.

=====  ================  ===================================================
bit    cfg_t field       effect when set
=====  ================  ===================================================
0      l0_btb_off        L0 BTB gives no predictions
1      tage_off          direction from the bimodal table alone
2      ind_off           indirect predictor off
3      ras_off           return address stack off
4      uop_cache_off     no uop-cache lookups or fills
5      loop_buffer_off   no new loop is locked, and a replay ends at the next
                         entry boundary
6      fusion_off        macro-op fusion off for every pair, with the uop-cache
                         rule of 4.2
7      sp_tracker_off    stack-pointer tracker off
8      prefetch_off      instruction prefetch off
=====  ================  ===================================================

4.2 CFG_FUSE_DISABLE
--------------------

A set bit turns fusion off for one pair. Bits 31:7 read as 0 and ignore
writes. Bit n stands for the pair of ``fuse_kind_e`` value n + 1, as listed
in the following table.

=====  ==================
bit    pair
=====  ==================
0      lui + addi
1      auipc + addi
2      auipc + jalr
3      auipc + ld
4      slli + srli
5      slli + add
6      add + ld
=====  ==================

A pair is also off while ``fusion_off`` is set. A write that turns fusion
off for a pair, here or through ``fusion_off``, clears the uop cache as a
fence.i does, and while a pair is off the uop cache caches no window that
holds it fused. No FTQ entry allocated after the write receives a fused
uop of such a pair from the uop cache.

4.3 CFG_STATUS
--------------

The status bits follow their inputs of the same cycle in which the read is
accepted. Bits 31:2 read as 0. The fields are listed in the following
table.

=====  ===========  ===============================================  =======
bit    name         meaning                                          input
=====  ===========  ===============================================  =======
0      STARTED      the first trap-and-redirect has given a PC       status_started_i
1      BP_READY     the predictor table sweep after reset is done    status_bp_ready_i
=====  ===========  ===============================================  =======

4.4 CFG_ID
----------

CFG_ID reads 0x464C5501, the characters "FL" followed by 0x55 and the
revision 0x01.

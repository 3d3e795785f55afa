.. ============================================================================
.. coverage.rst
.. Line and branch coverage of the RTL
.. ============================================================================

=========================
Line and branch coverage
=========================

1 Measurement
=============

Coverage is measured with Verilator 5.052, because the simulator counts no
coverage. ``make coverage`` (dv/coverage/coverage.mk) builds each unit
testbench of dv/unit/ and the top-level testbench ``tb_top`` once with
``--coverage-line --coverage-user --timing --assert``, runs every unit
testbench on the seeds in its ``seeds`` file and every top-level test of
``TOP_TESTS`` with the program of dv/top/top.mk at seed 1, and merges the
data files with ``verilator_coverage``. Up to four builds or runs go in
parallel. dv/coverage/summary.py then writes the per-file summary of the
files in rtl/ to ``$(BUILD)/coverage/summary.txt``, and
``$(BUILD)/coverage/annotate/`` holds the annotated sources.

A run counts only when it exits with status 0, prints ``TEST PASSED`` and
logs no error. Each run gets ``+verilator+error+limit+1000`` so that its
log shows the whole run, and any error still fails it. A top-level test
listed in dv/top/known_failures that fails is reported as a known failure
and its data is left out, because the run was not checked to the end. The
target fails when a build or run fails, when a data file is missing, when a
line of a data file or of the exclusion list cannot be parsed, when a file
of rtl/ that holds a module has no coverage point and is not listed as
having none, and when an exclusion matches no point. The figures are still
written in that case, headed by the list of missing runs.

The figures are counted as follows.

* Points are merged over every instance and every run, so a point counts
  as hit when any instance was hit in any run.
* A line is a source line named by a Verilator line point. It counts as
  hit only when every line point that names it was hit.
* A branch is one arm of an ``if`` or ``case``, including an implicit
  ``else``.
* Verilator places line points on procedural statements only, so
  continuous assignments and the arms of conditional operators are not
  part of either figure. Expression coverage is not measured.
* The cover properties of the RTL (``FLU_COVER``) are counted through
  ``--coverage-user`` and listed with their hits. They are not part of the
  line and branch figures.

The target is 90 % of the lines and 90 % of the branches of the RTL, after
the exclusions of section 3.

2 Results
=========

The latest ``make coverage``, made after the uop cache and the loop buffer
were connected to the top, measured 99.2 % of the lines (3,302 of 3,327)
and 97.6 % of the branches (1,578 of 1,616) on the runs that passed, and
failed. The sequencer testbench did not build under Verilator, because a
function called a task (fixed since, not rerun in this flow). Top tests
ras_repair and ras_repair_uc saw one return mispredicted after the RAS
repair, because the return was looked up before its first BTB write after
the predictor's sweep, and uc_vtype_exit did not reach its preconditions,
where all three pass in the simulator. ras_repair now starts its program
after the sweep and passes under Verilator when run by hand. Five files were below 90 % of their branches:
flu_ftq.sv (89.3 %), flu_icache_f3.sv (75.0 %), and flu_seq_desc.sv,
flu_seq_step.sv and flu_seq_vtype.sv, which lacked their unit test. The run
took 1,238 s.

The figures below are those of the run before the connection. The target
was met. Every run passed except the four known failures of dv/top/known_failures
(``hot_loop``, ``mispredict_latency_uop_cache``, ``vsetvl_tags`` and
``masked_fma``), which failed as they do on the simulator and are left out
of the figures.

The per-file figures are given in the following table. The last column
gives the excluded line points.

============================  =========  ======  =========  ======  ========
file                          lines      line    branches   branch  excluded
============================  =========  ======  =========  ======  ========
rtl/flu_aligner.sv            114/114    100.0%  72/72      100.0%  0
rtl/flu_bpu.sv                165/166    99.4%   84/84      100.0%  0
rtl/flu_btb.sv                48/48      100.0%  26/26      100.0%  0
rtl/flu_csr.sv                23/23      100.0%  10/10      100.0%  0
rtl/flu_decode.sv             69/69      100.0%  36/36      100.0%  0
rtl/flu_decoder.sv            278/278    100.0%  42/42      100.0%  0
rtl/flu_decoder_vec.sv        61/61      100.0%  54/54      100.0%  62
rtl/flu_ftq.sv                122/130    93.8%   48/54      88.9%   0
rtl/flu_ftq_fetch.sv          40/40      100.0%  26/26      100.0%  0
rtl/flu_ftq_store.sv          51/51      100.0%  28/28      100.0%  0
rtl/flu_fusion.sv             79/79      100.0%  20/20      100.0%  0
rtl/flu_icache.sv             168/168    100.0%  123/128    96.1%   0
rtl/flu_icache_miss.sv        50/50      100.0%  31/32      96.9%   0
rtl/flu_icache_store.sv       20/20      100.0%  13/14      92.9%   0
rtl/flu_ind_pred.sv           16/16      100.0%  2/2        100.0%  0
rtl/flu_itlb.sv               71/71      100.0%  42/42      100.0%  0
rtl/flu_l0_btb.sv             37/37      100.0%  18/18      100.0%  0
rtl/flu_predecode.sv          6/6        100.0%  2/2        100.0%  0
rtl/flu_prefetch.sv           22/22      100.0%  11/12      91.7%   0
rtl/flu_ram_flop.sv           1/1        100.0%  2/2        100.0%  0
rtl/flu_ras.sv                23/23      100.0%  10/10      100.0%  0
rtl/flu_reset_sync.sv         1/1        100.0%  2/2        100.0%  0
rtl/flu_rvc_expand.sv         77/77      100.0%  6/6        100.0%  0
rtl/flu_seq_crack.sv          276/283    97.5%   87/88      98.9%   0
rtl/flu_seq_rom.sv            12/12      100.0%  2/2        100.0%  0
rtl/flu_seq_vtype.sv          18/18      100.0%  24/24      100.0%  0
rtl/flu_sequencer.sv          84/84      100.0%  74/74      100.0%  0
rtl/flu_sp_tracker.sv         157/157    100.0%  45/46      97.8%   0
rtl/flu_tage.sv               93/93      100.0%  38/38      100.0%  0
rtl/flu_top.sv                19/19      100.0%  4/4        100.0%  0
rtl/flu_uop_cache.sv          77/78      98.7%   55/58      94.8%   0
rtl/flu_uop_cache_fill.sv     29/29      100.0%  48/50      96.0%   0
rtl/flu_uop_cache_tags.sv     67/67      100.0%  40/40      100.0%  0
rtl/flu_uop_queue.sv          54/54      100.0%  32/32      100.0%  0
rtl/flu_ram_sp.sv             no points  -       -          -       all
total                         2428/2445  99.3%   1157/1178  98.2%   62
============================  =========  ======  =========  ======  ========

Without the exclusions of section 3 the line figure is 96.9 % (2430 of
2508 lines), with flu_decoder_vec.sv at 50.8 %. After the exclusions one
file is below 90 % on its own: flu_ftq.sv at 88.9 % of branches (48 of 54),
with its unhit points at lines 326 to 330, 351, 546 to 548, 564, 567 and
672 to 674. The next lowest are flu_prefetch.sv at 91.7 % and
flu_icache_store.sv at 92.9 % of branches. The uop cache files are measured
by their unit testbench only, because the uop cache is not connected in
``flu_top``.

The cover properties of the RTL were all hit except
``ResolveDropped_C`` of flu_ftq.sv, which no run reached. The cover points
of the test plan (doc/verification.rst, section 5.1) are not coded as cover
properties in ``tb_top``, so this target does not measure them.

2.1 Runs
--------

Nearly all of the time goes into the C++ builds, and the uop cache
testbench takes the longest of them. A run that built every testbench took
1,048 s, and a run after a change of ``tb_top`` alone 202 s. The runs
themselves take a few seconds each.

Every testbench built under Verilator. The runs are listed in the
following table.

====================  =====================  ==========================================
testbench             runs                   result
====================  =====================  ==========================================
aligner               seeds 1 to 3           pass
bpu                   seeds 1 to 8           pass
csr                   seeds 1 to 3           pass
decode                seeds 1 to 3           pass
decode_ref            seeds 1 and 2          pass
ftq                   seeds 1 to 3           pass
fusion                seeds 1 to 3           pass
icache                seeds 1 to 8           pass
sequencer             seeds 1 to 3           pass
sp_tracker            seeds 1 to 3           pass
uop_cache             seeds 1 to 3           pass
uop_queue             seeds 1 to 3           pass
tb_top                every test of          36 pass, the four known failures fail
                      ``TOP_TESTS``
====================  =====================  ==========================================

The two timing cases that each run must reach are steered by handshake,
not by the random stream, because Verilator draws a different stream than
the simulator from the same seed. The icache testbench holds the last beat
of a fill in the L2 model and releases it from 6 cycles before to 6 cycles
after the invalidation of its line is offered, both counted from the first
beat, and fails with ``no invalidation met the last beat of its line in the
sweep`` if no kill falls in the install cycle. On every seed, in both
simulators, exactly one point of the sweep meets it. ``fence_i_fill`` holds
the bursts of the patched line in the L2 and the first fence.i redirect
until that burst is outstanding, and fails if it is not.

3 Exclusions
============

The exclusions are listed in dv/coverage/exclusions, each with its reason,
and are given in the following table.

======================  ======  ==================================================
file                    lines   reason
======================  ======  ==================================================
flu_decoder_vec.sv      43-107  Verilator 5.052 records no hit on the case arms of
                                a function called from a continuous assignment,
                                even when every arm is taken (shown with a small
                                module), so the arms of ``defined_categories``
                                always read zero. The categories it returns are
                                compared with the reference model by the
                                decode_ref testbench.
flu_ram_sp.sv           all     Every instance is mapped to a macro, so no
                                testbench elaborates the flop branch, which
                                holds the only statements of the file.
======================  ======  ==================================================

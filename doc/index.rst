.. ============================================================================
.. index.rst
.. Contents of the Fluela-IFU datasheet
.. ============================================================================

=====================
Fluela-IFU datasheet
=====================

1 Contents
==========

Fluela-IFU is a decoupled RV64GCV instruction front end that delivers up to
six uops per cycle to rename from a decoded-uop cache or from six decoders.
Its datasheet is made of the chapters listed in the following table.

==================  ===============================================================
file                content
==================  ===============================================================
architecture.rst    block diagram, units and storage, pipelines, mechanisms, errors
                    and budgets
interface.rst       ports, port types, transfer rules, requests that meet, reset,
                    latency and throughput at the ports
registers.rst       configuration registers and event lines
ftq.rst             fetch target queue and redirect control
bpu.rst             branch prediction
fetch.rst           ITLB, I-cache, miss buffers and prefetch
uop.rst             uop format and instruction decode table
decode.rst          predecode, aligner, decode stage and early redirects
sequencer.rst       sequencer ROM, vtype tracking, vector cracking and uop queue
fusion.rst          macro-op fusion
sp_tracker.rst      stack-pointer tracker
verification.rst    test plan, testbench and results
uop_cache.rst       uop cache (built as a unit, not yet connected)
uop_queue.rst       uop queue and loop buffer
protocol_model.rst  model of the I-cache and uop-cache invalidation protocol
formal.rst          proofs at the reduced sizes
coverage.rst        line and branch coverage
design_review.rst   failing cases found in the plan and their fixes
==================  ===============================================================

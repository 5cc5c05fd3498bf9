BPU testbench
=============

The BPU testbench (``dv/bpu``) plays the FTQ, fetch side, back end and
commit unit around ``lvf_bpu``. A model of the BPU, FTQ and commit unit
sections gives each block's prediction, snapshot and tables.

Running the tests
-----------------

You run one test, all its seeds, with ``make test-NAME``. A run prints each
scenario's count and ``PASS NAME seed N`` or ``FAIL NAME seed N``. An
``$error`` or a scenario reached too few times fails it. ``+test=NAME``,
``+seed=N`` and ``+cycles=N`` (watchdog, 400,000) select the run. Without
``+seed``, the test seed is the one draw of ``run_seed`` in
``lvf_tb_common_pkg``, made before any testbench process runs, so it follows
from the simulator's seed alone. The two simulators draw different test
seeds from one simulator seed, and a run with the same test seed gives the
same stream under both. Under Verilator 5.052, build with ``--binary --timing
--assert`` and add ``+verilator+seed+N`` or ``+seed=N``, and
``+verilator+error+limit+100000``.

Reference model and checks
--------------------------

The global history, the NLP and the bimodal counters are modelled exactly,
each fold from its definition. The uBTB pseudo-LRU is not modelled, so each
tag keeps a set of possible states, and the FTB keeps every version written
per block start, any of which a lookup may show from the newest one surely
out of the write buffer.

Every enqueued block must follow the chain of predicted next PCs, carry the
model's snapshot, and show s1, s2 and s3 results that follow from the model,
with each override set exactly when the prediction or history bits change.
``update.ready`` may stay low for at most 16 cycles and ``init_done`` must
rise 256 to 260 cycles after reset. A final probe must show every block's
newest FTB version.

Where the specification is open, the taken offset and size of a not-taken or
NLP prediction are not compared, ``br_before`` is read as a slot with
``br_valid`` set and ``br_taken`` clear, and the bimodal counters are those
of the enqueue cycle.

Directed sequences
------------------

The random tests mix sequences into their random traffic that reach their
scenario bounds whatever the seed:

* ``bpu_random``, ``bpu_tage_on`` and ``bpu_random_init`` take a detour at
  the start of every 5,000 cycles. A back-end flush sends the path into 14
  blocks that were never fetched, 4 KiB apart past the program. Six end in a
  taken branch (a back-end mispredict each), one loops 200 times over an
  alternating branch (s3 overrides with TAGE on), and seven end in a
  ``jal`` (an IFU redirect each), the last one back to the flushed op.
* ``bpu_history`` flushes three times in every 5,000 cycles at an op past a
  slot predicted not taken.
* ``local_random`` ends with a chain of 24 new branches, fewer than the
  entries, with TAGE-SC wrong on each for the first 2,000 cycles, so that
  each one allocates.

TAGE, SC, ITTAGE and the return stack are not modelled, so ``bpu_tage_on``
and ``bpu_tage_reset`` only check that an s3 result follows from the FTB
entry. Fused pairs and ``fence.i`` are not generated. In the scattered
benchmarks the closing ``bne`` lies beyond a branch's 4 KiB reach, so the
IFU redirects it once per iteration.

TAGE-SC testbench
-----------------

The TAGE-SC testbench (``dv/tage``) drives ``lvf_tage_sc`` against a C model
of the TAGE-SC section (``lvf_tage_ref.c``, over DPI). ``s3_taken`` and both
s3 meta fields must match it for every block in s3, and at the end the 400
last trained blocks are looked up again. The watchdog is 200,000 cycles.

A walk's clear is taken as seen in the next cycle. The reset input check is
weak, useful counters are checked only through the meta, ``theta`` never
reaches 0 or 255, and no test wraps the reset count during a walk.

Local history unit testbench
----------------------------

``lvf_local_tb`` (``dv/tage``) drives ``lvf_local`` against a C model of the
Local history section (``lvf_local_ref.c``) for ``full``, ``s1_ptr``,
``s3_taken`` and ``s3_meta``. A golden history of real-path blocks checks
each slot's ``hit``, ``entry``, ``index0`` and ``index1``. The BPU's use of
the unit is left to the ``top_local_*`` tests (see the verification
document, Local history).

Tests
-----

===========================  =====  ============================================
Test                         Seeds  Reaches
===========================  =====  ============================================
``bpu_loop``                 1      one block per cycle, no override
``bpu_nlp_region``           1      NLP targets across 8 KiB and 8 MiB
``bpu_ubtb_alias``           1      NLP aliases served by the uBTB
``bpu_ubtb_far``             1      50 refused far uBTB fills
``bpu_override``             1      one lost cycle per override
``bpu_full_restore``         1-2    restores at a full queue's oldest entry
``bpu_wbuf_one_bank``        1      a full write buffer, then the probe
``bpu_wbuf_both_banks``      1      both buffers full, then the probe
``bpu_ftb_repeat_miss``      1      62 in-flight copies filled in one way
``bpu_ftb_repeat_miss_far``  1      skipped repeated-miss fills
``bpu_reset``                1-2    six resets, first-cycle inputs
``bpu_reset_transfer``       1      a packet in the first reset cycle
``bpu_history``              1-4    200 mispredicts, back-to-back redirects,
                                    20 restarts past a not-taken slot
``bpu_random``               1-3    1,000 snapshots, 10 IFU redirects and
                                    back-end mispredicts, then the probe
``bpu_random_init``          4-5    ``bpu_random`` from random state
``bpu_tage_on``              1-3    100 s3 overrides
``bpu_tage_reset``           1-2    ``bpu_reset_transfer`` with TAGE-SC
``bpu_bench_*``              1      lost cycles per iteration, budget 27
``tage_alloc``               1-2    allocations in every table
``tage_useful_reset``        1-2    useful resets at the boundary packet
``tage_alt``                 1-2    ``use_alt`` steps and limits
``tage_sc``                  1-2    ``theta`` both ways, SC overrides
``tage_write_conflict``      1-2    lookups of rows written that cycle
``tage_redirect``            1-2    300 restarts
``tage_cfg``                 1-2    enable changes with a block in s2
``tage_alias``               1-2    aliased hits in every table
``tage_reset``               1-2    first-cycle lookups, cut walks
``tage_random``              1-3    every knob at once
``tage_random_init``         4-5    ``tage_random`` from random state
``local_random``             1-3    5,000 golden lookups, replays,
                                    10 allocations
``local_inflight``           1-2    the stall, pointer wraps
``local_full_queue``         1-2    restarts with 64 blocks in flight
``local_overrides``          1-2    s3 overrides of real-path blocks
``local_slots``              1-2    branches seen in both slots
``local_alias``              1-2    more allocations than entries
``local_cfg``                1      ``cfg_local`` toggles
``local_reset``              1-2    golden lookups after resets
===========================  =====  ============================================

The benchmark loop is the interface specification's (Performance figures).
Only ``make test-bpu_bench_scatter1m`` loses cycles, 9.2 per iteration
(0.965 blocks per cycle).

Faults planted in the reference models
--------------------------------------

These deliberate test bugs are applied alone to model copies by hand, and
each fails its test on seed 1 unless noted. A local fault also goes into a
stand-in of the unit, so only the golden history sees it.

=========================  ==================================================
Test                       Planted faults
=========================  ==================================================
``bpu_history``            143-bit fold, ``hist_oldest`` swapped, restore
                           counts a jump or the redirect slot, NLP index
                           ``pc[19:13]``, uBTB not-taken counter 2, bimodal
                           index ``pc[10:1]``, override without history,
                           slot 1 first, restart at ``cfi_pc``, waiting
                           block by next PC, s3 after a kill
``bpu_loop``               path without offset, ``br_before`` never set,
                           bimodal saturates at 2 or reads the next index,
                           next start plus 2, ``init_done`` at 257, real
                           path plus 4
``bpu_full_restore``       history modulo 256, hit updates dropped
``bpu_wbuf_one_bank``      both banks drain, depth 5 in stall or ready
                           rule, stall never clears
``bpu_*`` others           NLP regions swapped, slot 0 target bits 11:1,
                           ``useful`` ignored, no uBTB fill with NLP off,
                           ``nlp_hit`` without ``cfg.nlp``, versions never
                           written, outputs checked in reset
``tage_alloc``             T3 path from ``path[9:0]``, LFSR bit inverted or
                           taps ``16'hB401``, new entry counter 0,
                           allocation above T3, useful step on agreement
``tage_alt``               alternate always base, weak provider needs
                           ``use_alt`` above 0, strong providers step it
``tage_sc``                SC2 index without ``t0[7]``, provider weight 4,
                           confident or trained without a hit, ``theta`` 23,
                           ``tc`` limit 31, recent lists written in a walk
``tage_useful_reset``      bit 0 cleared first, period 16,383, walk ages a
                           written bank or ends a word early
``tage_random``            walk checks its own packet, useful counters from
                           tables or never recent, lists of 7, LFSR stepped
                           without a branch, slot 1 reads slot 0's base
``tage_*`` others          T0 fold not reversed, T2 ``alt_tag`` not shifted,
                           writes seen early, enables read at s1, reset
                           keeps ``use_alt``, walk keeps useful bits or
                           clears a cycle late
``local_inflight``         stall at 60, caught on seed 3 of 1 to 4
``local_overrides``        s3 override keeps its s2 bits
``local_random``           late bits survive a second restart
=========================  ==================================================

BPU testbench
=============

The BPU testbench (``dv/bpu``) plays every unit around ``lvf_bpu``. An FTQ
takes the blocks the BPU enqueues and applies its s2 and s3 results, a fetch
side checks each block against the code the way the check stage does, a back
end executes the blocks of the real path, and a commit unit trains the BPU
with one packet per committed block. The code comes from synthetic programs,
so every block has a known real path. A reference model, written from the
BPU, FTQ and commit unit sections and never from the RTL, gives the expected
prediction, history snapshot and table contents of every block.

Running the tests
-----------------

Each test is registered in ``dv/bpu/tests.mk`` and runs under ``make test``
with the rest. You run one test, all its seeds, with ``make test-NAME``, for
example ``make test-bpu_history``. A run prints its progress every 5,000
cycles, the number of times it reached each scenario it needs, and a closing
line ``PASS NAME seed N`` or ``FAIL NAME seed N``. Every check reports
through ``$error``, so the simulator's error count decides the result.

The plusarg ``+test=NAME`` picks the test and ``+seed=N`` sets the
testbench's own random generator, which otherwise takes its seed from the
simulator. A cycle watchdog ends a run after 400,000 cycles (``+cycles=N``).
The checker bound to ``lvf_bpu`` runs in every test.

The testbench also builds under Verilator 5.052 for coverage. Build it with
``--binary --timing --assert --top-module lvf_bpu_tb`` on the flattened lists
of ``dv/bpu/tests.mk``, and run it with ``+test=NAME +seed=N
+verilator+error+limit+100000`` so that the first ``$error`` does not stop the
run. Verilator draws other random numbers, so give ``+seed`` explicitly.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - Program
     - Instructions by PC (2 or 4 bytes, branch, ``jal``, ``jalr``, call and
       return marks), branch outcome patterns (never, always, periodic up to
       16, loop counts, taken only at first, random) and indirect target
       tables. Code outside the layout reads as 4-byte plain ops. An
       executor keeps the architectural PC, pattern counts and call stack.
   * - FTQ
     - Keeps the live entries, ``enq_ready`` with the reserve entry and
       ``early_sent`` rule, s2 and s3 writes with the priorities of the FTQ
       section, overrides, and the redirect truncation table. It drives
       ``kill`` in cycle 0 and ``restart`` in cycle 1 with the entry's
       snapshot, updated prediction, and the redirecting instruction's
       offset, kind, direction, call, return, size and PC.
   * - Fetch side
     - Checks every block in FTQ order once s3 has written it, with the stop
       rules of the IFU section (missed ``jal``, false hit, bad target, cut
       end, unpredicted ``jalr``), the spill and skip rule, and raises IFU
       redirects.
   * - Back end
     - Executes the blocks of the real path in order, raises a mispredict on
       a wrong direction or target, and a flush at a random op that
       refetches it.
   * - Commit unit
     - Consumes executed entries in order, builds the FTB entry and training
       packet as the commit unit section specifies, presents it three cycles
       later and holds it while ``update.ready`` is low. At most three
       blocks are in its pipeline.

Knobs set the fetch, execute and commit latencies, ``enq_ready``
backpressure, the flush rate, holds at a chosen block, commit holds, and
random changes of ``cfg.nlp`` and ``cfg.ubtb``.

Reference model
---------------

.. list-table::
   :header-rows: 1

   * - Part
     - How it is kept
   * - History
     - A 512-bit buffer written with the bits of every block on the path the
       BPU follows, at the block's pointer. Each expected snapshot is
       computed from the buffer: every fold from its definition (XOR of the
       last L bits) and never stepped, ``hist_oldest`` from the two bits at
       ``ptr - L``. Path history, restore bits and shift rules follow the
       predictor section.
   * - NLP
     - Exact: the 128 entries, written by each packet in the cycle it leaves
       the BPU, with the training table of the predictor section.
   * - uBTB
     - The pseudo-LRU victim is not modelled. Each uBTB tag keeps a set of
       possible states (absent, or present with an entry and counters), every
       fill adds the absent state to every other tag, and each s1 lookup
       keeps only the states that give the prediction the design shows.
   * - Bimodal
     - Exact: 1,024 pairs of counters, reset to 2.
   * - FTB
     - Every version written per block start. A lookup may show any version
       from the newest one that had surely left the write buffer before the
       block's s0 read, up to the newest one written. A buffer is taken to
       write only in a cycle in which s0 surely reads the other bank, holds
       a stalled block, or has nothing to read. A block filled twice may show
       any of its versions, and so may every block of a set filled a fourth
       time.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Start chain
     - Every enqueued block starts at the previous block's predicted next PC
       (after an s2 override, the s2 one), the restart target, or
       ``boot_pc`` as registered in reset.
   * - Snapshot
     - Every enqueued snapshot equals the reference, also after back-end and
       IFU restarts, so every committed block on the real path is covered.
   * - s1 prediction
     - Equals the NLP or uBTB reference, or the sequential block. The s3
       meta ``nlp_hit`` and ``ubtb_hit`` agree with it.
   * - s2 result
     - The FTB entry is an allowed version (all zero on a miss), the
       bimodal counters read are the reference's at the enqueue cycle, the
       prediction follows from both, and ``s2_override`` is set exactly
       when the prediction or the history bits differ from s1's.
   * - s3 result
     - Repeats s2's prediction and entry one cycle later, with the meta
       counters of s2 and zero tagged-predictor fields. A block keeps its FTB
       way while its set is exact. ``s3_override`` is never set, because s3
       holds no predictor until the tagged predictors are built.
   * - Pipeline
     - ``enq_valid`` only with a block in s1, never with ``kill`` or an
       override, and low otherwise only for a full write buffer, never two
       cycles in a row. ``s2_valid`` and ``s3_valid`` follow the enqueue of
       the previous cycle and the s2 block of the previous cycle without a
       kill. A block waiting for ``enq_ready`` keeps its start and snapshot.
   * - Update port
     - ``update.ready`` is low only before ``init_done`` or while the held
       packet has an FTB write for a bank whose buffer can be full, and
       never for more than 16 cycles. The reference applies every packet
       once, in the cycle it leaves, and the table checks hold against it.
   * - No update lost
     - At the end of the write-buffer, reset and random tests, training
       stops, both buffers drain, and a flush to every written block start
       must show its newest FTB version exactly.
   * - Reset and boot
     - Nothing offered or accepted from the second reset cycle, outputs
       known after reset, ``init_done`` 256 to 260 cycles after reset, the
       first block exactly one cycle after ``init_done`` with ``start``
       seen.
   * - Real path
     - The oldest unexecuted block must start where the real path continues.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Required
   * - ``bpu_loop``
     - A one-block and a three-block ``bne`` loop, and a loop whose block has
       a not-taken branch ahead of the taken one
     - 301 iterations of each at one block per cycle, no override
   * - ``bpu_nlp_region``
     - Six ``jal`` and ``bne`` blocks whose targets cross a boundary into the
       next or previous region, first at an 8 KiB boundary (FTB slot 0) and
       then at an 8 MiB boundary (NLP and FTB slot 1), then a cycle of
       ``jal`` jumps of up to 960 KiB across the 8 MiB boundary and within
       one 8 MiB region, each more than one 8 KiB region from its block
     - one block per cycle, every block from the NLP, in each cycle
   * - ``bpu_ubtb_alias``
     - Two, then four, taken blocks on one NLP index
     - two aliases at one block per cycle with one from the uBTB, and two
       uBTB blocks per iteration with four
   * - ``bpu_override``
     - Six taken ``jal`` blocks with the NLP and uBTB off, then on
     - one override and exactly one lost cycle per block, then none
   * - ``bpu_full_restore``
     - A chain of 90 two-branch blocks. The back end or the check stage is
       held at block 0 until 63 entries are live, then block 0 mispredicts
     - four redirects at the oldest entry of a full queue with at least 113
       history bits behind it (more than a 256-bit buffer would survive)
   * - ``bpu_wbuf_one_bank``, ``bpu_wbuf_both_banks``
     - 60 new ``jal`` blocks committed in a burst while the BPU runs a hot
       loop, three rounds, with every block in bank 0 or in bank runs of
       eight
     - stalls and ``update.ready`` low with each bank full, then the FTB
       probe
   * - ``bpu_ftb_repeat_miss``
     - One tight loop block with commits held, so 62 copies of it are in
       flight and each missed the FTB when it was predicted
     - every fill of the block in one way, and no set with two valid ways of
       one tag
   * - ``bpu_ftb_repeat_miss_far``
     - A ring of 40 blocks with commits held, so a copy trains after more
       than 16 writes of its bank
     - fills in one way each, and the skipped fills of the repeated-miss rule
   * - ``bpu_reset``
     - Six resets of 1 to 6 cycles in random traffic, with ``start``, a
       packet and ``enq_ready`` in the first cycle after reset, ``boot_pc``
       changed after reset, and ``start`` late in two rounds
     - 6 packets and 3 ``start`` pulses in the first cycle, then the FTB
       probe
   * - ``bpu_reset_transfer``
     - As ``bpu_reset``, with a packet still offered in the first reset cycle
     - 6 such cycles
   * - ``bpu_history``
     - Random programs with many branches, flushes, ``enq_ready`` at 90%
     - 200 mispredicts, 20 flushes, 20 IFU redirects, back-to-back
       redirects, 20 restarts past a not-taken slot, skipped parcels
   * - ``bpu_random``, ``bpu_random_init``
     - Random programs and knobs, commits held one stretch in four, then the
       FTB probe. ``bpu_random_init`` starts ``lvf_bpu`` from random state
     - mispredicts, IFU redirects, 1,000 compared snapshots
   * - ``bpu_bench_*``
     - The benchmark loop of the interface specification at five placements
     - at most 27 lost cycles per iteration

Throughput
----------

The benchmark loop is the one of the interface specification's performance
figures: 62 segments of 32 instructions and one of 16, each 32-byte aligned
and ending in a ``jal`` to the next in a shuffled order, 250 blocks and 63
taken branches per iteration. ``enq_ready`` stays high. The window runs from
the enqueue of the first block of iteration 4 to that of the last block of
iteration 13, and the figure is the blocks of the real path in it divided by
its cycles. The architecture's budget is at most 27 lost cycles per
iteration.

.. list-table::
   :header-rows: 1

   * - Placement
     - Make target
     - Blocks per cycle
     - Lost cycles per iteration
   * - contiguous, 8 KiB aligned
     - ``make test-bpu_bench_aligned``
     - 1.000
     - 0.0
   * - contiguous, across an 8 KiB boundary
     - ``make test-bpu_bench_cross``
     - 1.000
     - 0.0
   * - contiguous, across a 16 KiB boundary
     - ``make test-bpu_bench_offset``
     - 1.000
     - 0.0
   * - scattered over 64 KiB
     - ``make test-bpu_bench_scatter64k``
     - 1.000
     - 0.0
   * - scattered over 1 MiB
     - ``make test-bpu_bench_scatter1m``
     - 0.965
     - 9.2
   * - two pieces 512 KiB apart, 14 segments of each jumping to the other
     - ``make test-bpu_bench_pairs512k``
     - 1.000
     - 0.0

In the scattered placements the NLP holds every ``jal`` target, because its
entries use 8 MiB regions. Only the taken blocks that collide in its 128
entries go to the uBTB (100 of 630 in the window over 64 KiB, 140 over
1 MiB). The 1 MiB window also holds 29 s2 overrides and 9 IFU redirects. The
redirects all come from the loop's closing ``bne``, whose target lies more
than one 8 KiB region away, so FTB slot 0 stores it as far (see Limits of the
testbench). The scattered order is drawn from the simulator's random numbers,
so an edit of the BPU testbench can change the placement that a seed gives
and move these figures by a few cycles.

In the two-piece placement each crossing block of one piece has the same NLP
index and the same ``pc[18:1]`` as a crossing block of the other. With a
9-bit NLP tag (``{pc[4:1], pc[16:12]}``) the two looked like one block and
overwrote each other's entry, and the placement lost 28.0 cycles per
iteration. The 15-bit tag keeps them apart, so the second block of each pair
goes to the uBTB.

Where the specification is open
-------------------------------

The testbench does not compare these values, or follows the stated reading:

* ``taken_offset`` and ``taken_is_rvc`` of a not-taken prediction, the
  offsets of invalid slots in an s1 prediction, and ``taken_is_rvc`` of an
  NLP prediction, because the training packet carries no size for the taken
  instruction.
* The NLP's ``br_before`` is taken as a packet slot with ``br_valid`` set and
  ``br_taken`` clear, and ``nlp_hit`` as a valid entry with a matching tag.
* The bimodal counters of a block are those of the cycle it enqueues.
* s0 is taken to read no FTB bank while s1 waits for ``enq_ready``. The
  write-buffer bound gives no drain to such cycles, so a design that does
  read them passes too.
* A uBTB entry that takes an FTB entry written with ``valid`` 0 may also be
  dropped.

Limits of the testbench
-----------------------

* In the scattered placements the benchmark's closing ``bne`` can lie further
  from the first segment than a conditional branch reaches (4 KiB), so those
  programs could not be assembled. In ``bpu_bench_scatter1m`` it lies about
  300 KiB away, and the IFU redirects it once per iteration.
* The FTB pseudo-LRU is not modelled, so blocks in a set filled a fourth
  time, or filled twice, are checked only against their own versions. In
  ``bpu_random`` about half the probed blocks fall under this rule.
* The reference predicts from the FTB and the counters only, so the tests
  run with ``cfg.ras`` and ``cfg.ittage`` off and compare neither the return
  stack fields of the snapshots nor the ITTAGE meta. The return stack still
  pushes, pops and stalls s1 in these runs. It has its own testbench (see
  the unit testbenches), and ITTAGE is exercised only by the top-level tests.
* No TAGE or SC exists yet, so their meta fields are only checked to be
  zero.
* Fused pairs are not generated, because the BPU sees them only as the
  mapped offset of a restart.
* Code changes are made without a ``fence.i`` model. The fetch side and the
  back end see the new code from then on.

Faults planted in the reference model
-------------------------------------

To show that the checks can fail, these deliberate test bugs were applied one
at a time to scratch copies of the testbench (never to the RTL), and the
named test was run on simulator seed 1. Every one was caught by a comparison
with the design, and the copies were then deleted. This was done by hand and
is not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test
   * - Table 3 folded over 143 bits
     - ``bpu_history``
   * - ``hist_oldest`` bits swapped
     - ``bpu_history``
   * - History buffer indexed modulo 256 with a 9-bit pointer
     - ``bpu_full_restore``
   * - Path history without the taken offset
     - ``bpu_loop``
   * - Restore adds a bit for a jump
     - ``bpu_history``
   * - Restore counts a slot at the redirect offset
     - ``bpu_history``
   * - NLP index from ``pc[19:13]``
     - ``bpu_history``
   * - NLP next and previous regions swapped
     - ``bpu_nlp_region``
   * - NLP ``br_before`` never set
     - ``bpu_loop``
   * - NLP entry always rewritten, ``useful`` ignored
     - ``bpu_ubtb_alias``
   * - uBTB fill counter 2 for a not-taken branch
     - ``bpu_history``
   * - uBTB not filled for taken blocks with the NLP off
     - ``bpu_override``
   * - Bimodal counters saturate at 2
     - ``bpu_loop``
   * - Bimodal index ``pc[10:1]``
     - ``bpu_history``
   * - Bimodal counters read at the next index
     - ``bpu_loop``
   * - Write buffers drain both banks on every s0 read
     - ``bpu_wbuf_one_bank``
   * - Stall rule with a buffer depth of 5
     - ``bpu_wbuf_one_bank``
   * - ``update.ready`` rule with a buffer depth of 5
     - ``bpu_wbuf_one_bank``
   * - Stall flag that never clears
     - ``bpu_wbuf_one_bank``
   * - Override rule without the history bits
     - ``bpu_history``
   * - Slot 1 taken ahead of slot 0
     - ``bpu_history``
   * - FTB slot 0 target stored from bits 11 to 1
     - ``bpu_nlp_region``
   * - FTB updates of hit entries dropped
     - ``bpu_full_restore``
   * - FTB versions never marked written
     - ``bpu_wbuf_both_banks``
   * - Next start two bytes after the predicted one
     - ``bpu_loop``
   * - Restart expected at ``cfi_pc``
     - ``bpu_history``
   * - Waiting block recorded by its next PC
     - ``bpu_history``
   * - s3 expected after a kill
     - ``bpu_history``
   * - ``init_done`` expected after 257 cycles
     - ``bpu_loop``
   * - Outputs checked in the first reset cycle
     - ``bpu_reset``
   * - Real path four bytes on
     - ``bpu_loop``
   * - ``nlp_hit`` expected without ``cfg.nlp``
     - ``bpu_override``

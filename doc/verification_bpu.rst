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
     - Repeats s2's entry one cycle later, with the meta counters of s2 and
       a zero indirect-predictor field. A block keeps its FTB way while its
       set is exact. With ``cfg.tage`` off in the block's s2 cycle, the
       prediction is s2's. With it on, TAGE-SC is not modelled, so the
       prediction must follow from the entry for some direction of each
       slot, and ``s3_override`` is set exactly when that prediction or its
       history bits differ from s2's. The next block then starts at the s3
       target with the history after the s3 bits. The TAGE and SC meta are
       not checked here. The TAGE-SC testbench checks them.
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
   * - ``bpu_ubtb_far``
     - A ``jalr`` to a block 32 MiB away, a ``jalr`` on to a block 31.75 MiB
       back, and a ``jal`` that closes the cycle, with the NLP on and then
       off
     - the uBTB never holds either far block, and at least 50 fills are
       refused in each round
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
   * - ``bpu_tage_on``
     - As ``bpu_random`` without the probe, with TAGE and SC on and both
       enables changed at random (2 per mille of cycles)
     - 100 s3 overrides, each checked with the history it restarts with
   * - ``bpu_tage_reset``
     - ``bpu_reset_transfer`` with TAGE and SC on
     - the same reset scenarios, with s3 overrides checked as in
       ``bpu_tage_on``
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
* The reference predicts with the bimodal base, so TAGE and SC are off in
  every test but ``bpu_tage_on`` and ``bpu_tage_reset``, which check only
  that each s3 result follows from the FTB entry. The TAGE, SC and ITTAGE
  meta are not checked.
* The reference predicts from the FTB and the counters only, so the tests
  run with ``cfg.ras`` and ``cfg.ittage`` off and compare neither the return
  stack fields of the snapshots nor the ITTAGE meta. The return stack still
  pushes, pops and stalls s1 in these runs. It has its own testbench (see
  the unit testbenches), and ITTAGE is exercised only by the top-level tests.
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

TAGE-SC unit testbench
----------------------

The TAGE-SC testbench (``dv/tage``) drives ``lvf_tage_sc`` alone through the
flat ports of its specification, the way the BPU and the commit unit drive
it. A reference model in C (``dv/tage/lvf_tage_ref.c``), called over DPI in
every cycle, keeps the same tables and registers. It was written from the
TAGE-SC section of the branch prediction unit's document, never from the
RTL, and it gives the expected directions and meta of every block that
reaches s3. The checker bound to ``lvf_tage_sc`` runs in every test.

You run one test, all its seeds, with ``make test-NAME``, for example
``make test-tage_alloc``. The plusargs ``+test=NAME``, ``+seed=N`` and
``+cycles=N`` work as in the BPU testbench, and the cycle watchdog stops a
run after 200,000 cycles. Each run prints its progress every 5,000 cycles,
a summary of the events the model counted, the count of each scenario it
needs, and ``PASS NAME seed N`` or ``FAIL NAME seed N``. A scenario reached
fewer times than needed fails the test.

The testbench and the model also build under Verilator 5.052 with
``--binary --timing --assert --top-module lvf_tage_tb`` on the flattened
lists of ``dv/tage/tests.mk`` and the model's C file. Give ``+test``,
``+seed`` and ``+verilator+error+limit+100000`` when you run it.

Stimulus
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - Programs
     - Sites of up to two slots (two branches, a branch in either slot, a
       branch and a jump, a jump alone) at random PCs, with outcome patterns
       (always, never, periodic up to 16, loops of 20 to 130 trips,
       correlated with two global history bits up to 140 back, biased,
       random). The real path follows each site's successors. Outside
       ``tage_alloc`` it also jumps to any site of the group with a chance
       of 2% per block, so that it never locks into one cycle.
   * - History
     - A 512-bit global history and the 16-bit path history of the real
       path, updated with the BPU's shift rules. Every fold is computed from
       its definition. Directed parts also use random history states, whose
       fields need not come from one history.
   * - Lookup side
     - ``s0_valid`` for the next block when s1 is empty or advancing,
       ``s1_advance`` with random stalls, and repeated lookups of a waiting
       block. A mispredicted block is followed by wrong-path blocks until a
       restart looks up the next real block with its saved history, often
       while a wrong-path block waits in s1.
   * - Base direction
     - A two-bit counter per block start and slot, trained with the
       packets, or a fixed direction in the directed parts.
   * - Commit side
     - One packet per real-path block that reached s3, in order, once, with
       the meta the model expected, a delay of 1 to 40 cycles after s3, and
       commit holds that release bursts of one packet per cycle. Wrong-path
       blocks and probes never train.
   * - Enables
     - ``cfg_tage`` and ``cfg_sc`` set at random, often while a block is in
       s2.
   * - Reset
     - ``rst_n`` low for 1 to 6 cycles with random lookups and packets
       offered, 0 to 2 idle cycles, then the 256-row walk on ``init_valid``
       and ``init_row``, in row order or in random order, sometimes cut by a
       second reset.

Reference model
~~~~~~~~~~~~~~~

The model holds the four tagged tables with their useful counters, the four
SC tables, ``use_alt``, ``theta``, ``tc``, the LFSR, the reset count and
phase, the aging walk's word and done flags, the recent lists of useful
writes, and the blocks in s1 and s2. It
applies the timing rules of the specification: a lookup reads the tables as
left by the packets of two or more cycles before and by the aging writes of
earlier cycles, a block's lookup data stays fixed while it waits in s1,
``use_alt``, ``theta`` and the enables are read in the block's s2 cycle, and
the flops a packet changes change at the end of its cycle. Training takes the
prediction counters from the packet's meta and each useful counter from the
table's recent list, or else from the meta. In each cycle of the aging walk, the
banks that have not aged the current word and carry no landing packet write
and no array walk age it. A walk cycle below row 128 clears the RAM word of
that number (two rows with their useful counters) and the SC row, at the end
of the cycle. A lookup or packet that reads a row no walk has cleared since
reset stops the test, because the stimulus broke a rule of the unit.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - s3 result
     - For every block in s3, including wrong-path blocks and probes,
       ``s3_taken``, ``s3_tage_meta`` and ``s3_sc_meta`` equal the model's
       exactly, with no unknown bit.
   * - No write lost
     - At the end of every test, lookups stop, the last packets land, and
       the 400 most recently trained blocks are looked up again.
   * - Real path
     - Every real-path block reaches s3 once and in order (a check of the
       testbench itself).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Required
   * - ``tage_alloc``
     - Periodic and correlated branches, then twelve long loops, then 14
       blocks that differ only in ``pc[29:21]``, so that they share every
       row with different tags, each trained four times against its base
     - 20 allocations in each table and in the second free table, 4 with
       no free table, 20 providers in T1, T2 and T3
   * - ``tage_useful_reset``
     - 400 sites of mixed patterns, with a block pair set up twice so that
       a misprediction has T3 as its only candidate, with a useful count of
       2 and then 3. The packet that finds the reset count at 16,383
       mispredicts that block, and it is looked up after every further
       packet until it allocates
     - 2 useful resets, both boundary packets, allocation in T3 after the
       count ran out, 10 allocations into entries freed by a reset
   * - ``tage_alt``
     - Biased and random branches, then correlated ones
     - 50 steps of ``use_alt`` each way, 50 weak providers overruled and 50
       kept, 50 lookups with ``use_alt`` negative, 10 steps at its limits
   * - ``tage_sc``
     - Random, biased, then loops and short periods, then 200 new blocks
       trained taken against a not-taken base
     - ``theta`` up and down twice each, 100 confident sums, 20 SC
       overrides of TAGE
   * - ``tage_write_conflict``
     - One block looked up in every cycle with its packet one cycle after
       s3, then with s1 advancing 30% of the time, then program traffic
       with commit holds of up to 200 cycles
     - 1,000 lookups of a row written in the same cycle and 1,000 first
       seeing a write, 1,000 packets with stale meta, 200 blocks waiting in
       s1 over a write, 100 packets in back-to-back cycles
   * - ``tage_redirect``
     - Mispredicts on 15% of real blocks, repeated lookups, stalls
     - 300 restarts (30 replacing a waiting block), 300 wrong-path results,
       50 repeated lookups
   * - ``tage_cfg``
     - Enables drawn again in 15% of cycles
     - 500 results of each setting, 200 changes with a block in s2, 100
       final directions other than the base
   * - ``tage_alias``
     - A block trained until its provider is table j, then a second block
       whose pc, history folds and path differ in bits whose effects on
       table j's index and tag cancel
     - 3 aliased hits in each table
   * - ``tage_reset``
     - Eight resets in traffic. Before each, a block is trained into useful
       entries in the rows that the walk clears last (a RAM word and an SC
       row).
       In the first cycle after the walk it is looked up, and a packet with
       the meta of its first lookup mispredicts it
     - a hit before every reset, a useful entry before half of them, the
       first-cycle lookup and packet in every round, 4 walks in random
       order, 2 walks cut by a reset
   * - ``tage_random``, ``tage_random_init``
     - Every knob at once. ``tage_random_init`` starts ``lvf_tage_sc`` from
       random state
     - providers and allocations in the lower tables, 10 packets writing
       one table for both slots, 10 restarts, and in ``tage_random`` an SC
       override and a packet stepping ``use_alt`` for both slots

Where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The outputs are compared only in cycles in which a block is in s3. The
  specification defines nothing else.
* The unit has no write buffer, because the write register of every table
  is free again in every cycle, so no buffer can fill. ``tage_write_conflict``
  instead sends a packet in every cycle for 4,000 cycles while the same rows
  are looked up.
* A walk cycle's clear is taken as seen by a lookup or packet in the next
  cycle, because the specification says the rows are written in the walk
  cycle. ``tage_reset`` relies on it in the first cycle after the walk.
* An SC-trained slot, for ``tc``, is taken as a slot that met the SC
  training condition.
* The packet offered in the last reset cycle cannot be told apart from one
  that was ignored, because reset and the walk clear everything it could
  change. The check that the unit ignores inputs in reset is therefore weak.
* Writing a newly allocated entry's useful count as 0 changes the RAM only
  when the count that training took from its recent list or meta was older
  than the RAM's. No test requires such a packet.

Limits of the TAGE-SC testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The useful counters are checked as the lookup reads them into the meta.
  Counters that no block looks up again are not checked.
* No test wraps the reset count while an aging walk runs. A walk ends
  after 128 cycles unless training keeps one bank's write port busy in
  nearly every cycle, far fewer than the 16,384 packets of a period.
* ``theta`` never reaches 0 or 255, and SC counters are trained at their
  limits only now and then in random traffic (no test requires it).
* The unit is tested alone. Its s3 override, the history correction, the
  meta in the FTQ and the training by the commit unit are outside this
  testbench. The history restore on a redirect is the BPU's, so this
  testbench only presents restored history states to the unit.
* Packets carry the meta that the model expected for their block, except
  the counting packets of ``tage_useful_reset``, which carry the meta of a
  lookup without a hit. No packet carries field values that no lookup gives
  (for example a provider without a hit).

Faults planted in the TAGE-SC model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These deliberate test bugs were applied one at a time to scratch copies of
the reference model (never to the RTL), and the named test was run on
simulator seed 1. Every one was caught by a mismatch of an s3 result with the
design, and the copies were then deleted. This was done by hand and is not
part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test
   * - T0 tag fold not reversed
     - ``tage_alias``
   * - T2 tag with ``alt_tag`` not shifted
     - ``tage_alias``
   * - T3 path term from ``path[9:0]``
     - ``tage_alloc``
   * - SC2 index without ``t0[7]``
     - ``tage_sc``
   * - Alternate always the base direction
     - ``tage_alt``
   * - Weak provider gives way only with ``use_alt`` above 0
     - ``tage_alt``
   * - ``use_alt`` stepped for strong providers too
     - ``tage_alt``
   * - LFSR bit inverted in the allocation choice
     - ``tage_alloc``
   * - LFSR taps ``16'hB401``
     - ``tage_alloc``
   * - LFSR stepped by packets without a branch
     - ``tage_random``
   * - New not-taken entry with counter 0
     - ``tage_alloc``
   * - Allocation also above a T3 provider
     - ``tage_alloc``
   * - Provider's useful count stepped when it agrees with the alternate
     - ``tage_alloc``
   * - Useful reset clears bit 0 first
     - ``tage_useful_reset``
   * - Useful reset every 16,383 packets
     - ``tage_useful_reset``
   * - Aging walk also ages a bank that takes a packet write
     - ``tage_useful_reset``
   * - Aging walk ends one word early
     - ``tage_useful_reset``
   * - Aging walk checks the write ports of the packet of its own cycle and
       starts in the wrap cycle
     - ``tage_random``
   * - Training reads the useful counters from the tables, not the meta
     - ``tage_random``
   * - Training never takes a useful counter from the recent list
     - ``tage_random``
   * - Recent lists of 7 entries
     - ``tage_random``
   * - Recent lists written while an aging walk runs
     - ``tage_sc``
   * - SC provider weight 4
     - ``tage_sc``
   * - SC confident without a table hit
     - ``tage_sc``
   * - SC trained without a table hit
     - ``tage_sc``
   * - ``theta`` reset to 23
     - ``tage_sc``
   * - ``tc`` limit 31
     - ``tage_sc``
   * - Table writes seen by lookups one cycle early
     - ``tage_write_conflict``
   * - Enables read in the s1 advance cycle
     - ``tage_cfg``
   * - Reset keeps ``use_alt``
     - ``tage_reset``
   * - Walk leaves the useful counters of the RAM word
     - ``tage_reset``
   * - Walk clears the RAM word one cycle late
     - ``tage_reset``
   * - Slot 1 reads slot 0's base direction
     - ``tage_random``

Local history unit testbench
----------------------------

The local history testbench (``dv/tage``, top ``lvf_local_tb``) drives
``lvf_local`` alone through the ports of the branch prediction unit's
document (Local ports), the way the BPU, the FTQ and the commit unit drive
it. A reference model in C (``dv/tage/lvf_local_ref.c``), written from the
Local history section and never from the RTL, is called over DPI in every
cycle and gives the expected ``s1_ptr``, ``full``, ``s3_taken`` and
``s3_meta``. You run a test with ``make test-NAME``, for example
``make test-local_random``. The plusargs ``+test=NAME``, ``+seed=N`` and
``+cycles=N`` work as in the TAGE-SC testbench, and ``+verbose=1`` prints
every cycle's inputs and the golden history's appends. The watchdog stops a
run after 400,000 cycles.

Stimulus
~~~~~~~~

The program is a set of 4-byte branches and jumps at random PCs, each branch
with a periodic pattern of period 2 to 16, some with random outcomes. The
real path is resolved one instance at a time, independently of block
boundaries, so a block that starts after a redirect inside an older block
holds the same branches in other slots. A block's FTB entry holds the first
two sites of its 32-byte window. Some blocks miss the FTB, and some are
looked up with a stale entry that lacks their first branch, which then
appends only when it redirects.

Blocks pass through s1, s2 and s3 as in the BPU. s1 enqueues when ``full``
is low, the queue holds fewer than 64 blocks and no kill, restart or s3
override happens in the cycle. The bimodal and TAGE-SC directions are drawn
near the real outcome. s3 overrides when the final prediction (from
``s3_taken``) differs from s2's, and sometimes for a target alone, and drops
the s2 block. A real-path block whose final prediction is wrong gets a kill
1 to 12 cycles later (40 in ``local_inflight``) and a restart in the next
cycle with its snapshot, its slots and the resolved branch. Replays restart a
correct block at an op between its start and its taken slot, with
``restart_cfi_valid`` low. One packet per committed block, with the meta,
snapshot and slots it committed, is sent 2 to 20 cycles after s3, with commit
holds.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Model
     - ``full`` in every cycle, ``s1_ptr`` in every cycle without a restart
       or s3 override, and ``s3_taken`` and ``s3_meta`` for every block that
       was in s2, equal the model's exactly.
   * - Golden history
     - For every real-path block, each slot's ``hit``, ``entry``,
       ``index0`` and ``index1`` equal those computed from the history that
       the real path alone gives. The testbench keeps, per entry, an
       unbounded list of the bits that real-path blocks appended, cut back to
       a block's start when it is overridden or restarted, and its own copy of
       the entry tags from the allocation rule. This checks the exactness of
       the repair without the circular buffers, pointers and stall.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Required
   * - ``local_random``
     - 24 sites and 4 tag twins, 5% random outcomes, a replay right after
       10% of restarts
     - 5,000 golden lookups, restarts, replays, restarts in consecutive
       cycles that drop the first one's late bits, s3 overrides,
       allocations, chooser steps both ways, local directions used
   * - ``local_inflight``
     - one branch looping in one block with slow commits, then a block at
       0x0FFF_FFF8 whose two branches share a local tag, reached from the
       loop and then alone with slot 0 never and slot 1 always taken
     - restarts with 3 or more instances of the branch in flight, the stall,
       pointer wraps, two bits appended to one entry, restarts appending two
       bits, slot 1 training slot 0's row, a counter read through the last
       packet's write
   * - ``local_full_queue``
     - commit held every 200 commits until 64 blocks are in flight, then a
       replay at the oldest or youngest block that can be replayed
     - 64 blocks in flight, restarts with 64 in flight
   * - ``local_overrides``
     - bimodal right half the time, target-only overrides
     - s3 overrides of real-path blocks with new directions, kills with a
       block in s2
   * - ``local_slots``
     - four programs of 40 sites in 512 bytes, 30% of blocks with two or
       more sites looked up with a stale entry that lacks the first branch
     - branches seen in both slots and held by two blocks, packets whose
       slot 0 is another branch than the meta's slot 0
   * - ``local_alias``
     - four programs of 64 sites and 8 tag twins, 40% random outcomes,
       TAGE-SC right 60% of the time
     - more allocations than entries, tries that meet a useful entry,
       lookups of a branch with a tag twin
   * - ``local_cfg``
     - ``cfg_local`` toggled at random
     - toggles, local directions used
   * - ``local_reset``
     - six resets in mid-traffic with junk inputs
     - golden lookups after the resets

Faults planted in the local model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These deliberate test bugs were applied to scratch copies of the reference
model together with a behavioral stand-in of the unit that follows the same
text, so that model and design agree and only the golden history can see
them. The copies were then deleted. This was done by hand and is not part of
``make test``.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test and seed
     - Result
   * - The stall at 60 outcomes in flight instead of 45
     - ``local_inflight``, seeds 1 to 4
     - golden history mismatch on seed 3. Seeds 1, 2 and 4 failed only the
       stall cover, because 64 blocks of one bit seldom reach 60.
   * - An s3 override keeps the bits its block appended at s2
     - ``local_overrides``, seed 1
     - golden history mismatch
   * - A restart's late bits survive a second restart in the next cycle
     - ``local_random``, seed 1
     - golden history mismatch

Limits of the local testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An s2 override only drops the s1 block, which the unit never sees, so it
appears here as a cycle without an enqueue. The testbench does not check the
BPU's use of the unit: that ``s3_taken``
forms the s3 prediction, that the FTQ keeps ``s1_ptr`` and ``s3_meta`` and
returns them in restarts and packets, and that the commit unit's slot offsets
are those of the block's FTB entry. The ``top_local_*`` tests check the
snapshots and meta that come back (see the verification document, Local
history), and the direction tests cover the rest only through the
misprediction rate.

Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and worked from the requirements and the plan alone. They worked
concrete cases through the plan and kept only faults they could show. A second
review of the plan, done the same way, added five cases, and a review of the
micro-op cache's plan, by a reviewer who had no part in it, added six, and a
review of the five-cycle release and of the separation of the two fetch
paths, done the same way, added five, and a review of the local history's
specification added seven. The table gives each
failing case, its severity, the fix now in the design, and the test or run
that covers it. A case marked "not yet run" has no test that reaches it yet,
and its rule is already in the specification.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The fetch of the redirect target, started in the redirect cycle, was
       sent a second time when s1 wrote its FTQ entry, so its ops were
       delivered twice.
     - critical
     - That fetch is the send of entry ``i + 1``. The entry is marked as
       already sent, and ``ifu_ptr`` advances with ``bpu_ptr`` when s1
       writes it. The same holds for IFU redirects.
     - ``ftq_early_send``, ``top_collide``, and the reference model's check for an FTQ index and offset delivered twice in every top-level test
   * - R2
     - A branch released before s3 carried s1's predicted direction, so a
       later s3 flip went unnoticed by the back end and wrong-path ops
       committed.
     - critical
     - Ops carry no prediction. The back end reads the final prediction
       through the PC read ports, and a block leaves the check stage only
       once its prediction is final, so no op is released before s3 has
       passed its entry.
     - ``ftq_pcr``, ``top_collide``
   * - R3
     - A block served by the micro-op cache lost the spill bit of its last
       32-bit instruction, so the next block decoded its upper half as an
       op.
     - critical
     - Every block passes its spill bit on in FTQ order, whichever path
       serves it, and micro-op lines store it. Both paths enter the same
       check stage, which hands the bit on.
     - ``top_rvc_dense``, ``top_review_s2``, ``top_uop_paths``,
       ``top_uop_toggle``
   * - R4
     - A micro-op line filled while a branch was predicted taken hit after
       the prediction changed, and the ops after the branch were never
       fetched.
     - critical
     - Lines record their end, fills take the whole window, and only a hit
       that reaches the predicted end kills the cache-path copy. A lookup
       hits only with every line of the window, so it reaches any end.
     - ``top_uop_paths`` (a branch whose direction changes between fill and
       hit, blocks of more than 8 ops)
   * - R5
     - A mispredict on a fused ``auipc``/``jalr`` was applied at the
       ``auipc``, so the return stack missed the call and the jump slot was
       trained on the wrong instruction.
     - critical
     - The FTQ maps a mispredict on a fused pair whose second instruction is
       a jump to the jump's offset for truncation, repair and training.
     - ``ftq_fused``, ``top_far_calls``
   * - R6
     - A redirect into a full FTQ made the redirect-cycle fetch write an
       entry that was still waiting to commit.
     - critical
     - One entry is kept in reserve for the first block after a redirect,
       and writeback is accepted only inside [``commit_ptr``,
       ``bpu_ptr``).
     - ``ftq_full_queue``, ``ftq8_full_queue``, ``top_full_queue``, ``top_full_stall``
   * - R7
     - Lines cached in machine mode were fetched in supervisor mode from a
       region that PMP denies, with no fault.
     - critical
     - A 16-entry PMP checker checks both lines of every cache-path window,
       and micro-op lines are tagged with the privilege.
     - ``mem_pmp``, ``top_pmp``, ``top_pmp_cache_path``
   * - R8
     - An address-specific ``sfence.vma`` inside a superpage left micro-op
       lines of that page hitting.
     - critical
     - An address-specific ``sfence.vma`` clears every non-global micro-op
       line of its ASID, or every line when it names no ASID.
     - ``a_uop_no_hit_after_clear``, ``top_uop_sfence``
   * - R9
     - A call chain deeper than the return stack overwrote an uncommitted
       push, and a later redirect restored a wrong return address.
     - major
     - s1 stalls while the speculative stack has no free slot.
     - ``ras_random`` (the stall with commits held back), and the return
       stack checker's rule that no push lands on a live slot, in every
       top-level and BPU test
   * - R10
     - The next-line predictor mispredicted every target across an 8 KiB
       boundary and aliased heavily, which put the micro-op path below 7.2
       ops per cycle.
     - critical
     - NLP entries carry a region state, and the uBTB allocates only for
       taken blocks the NLP got wrong. The NLP now keeps its target in the
       FTB jump slot's format (8 MiB regions), because with 8 KiB regions
       it left far ``jal`` targets to the uBTB, which thrashed. With 8 KiB
       regions ``make test-bpu_bench_scatter64k`` lost 41.0 cycles per
       iteration and ``make test-bpu_bench_scatter1m`` lost 69.1. With the
       jump format they lose 0.0 and 9.2. A review of that change found
       that blocks 512 KiB apart then shared NLP entries, because the 9-bit
       tag held only ``pc[16:12]``, and ``make test-bpu_bench_pairs512k``
       lost 28.0 cycles per iteration. The tag is now 15 bits
       (``pc[22:12]``) and that placement loses none.
     - ``bpu_bench_aligned``, ``bpu_bench_cross``,
       ``bpu_bench_scatter64k``, ``bpu_bench_scatter1m``,
       ``bpu_bench_pairs512k``,
       ``bpu_nlp_region``, ``top_perf_cache_cross8k``
   * - R11
     - Boundaries, expansion and fusion in one stage did not fit in 3.0 ns.
     - major
     - Fusion moves to its own stage F4, and the check stage becomes F5.
     - ``top_latency_cache`` (6 cycles) and ``make synth-lvf_ifu``
   * - R12
     - ``sfence.vma`` had to search the micro-op tag SRAM.
     - major
     - Valid, G and ASID bits of micro-op lines are flops.
     - ``a_uop_no_hit_after_clear``, ``top_uop_sfence``
   * - R13
     - A 256-bit history buffer let a restore read bits that younger blocks
       had overwritten.
     - major
     - The global history buffer holds 512 bits.
     - ``bpu_full_restore``, ``top_full_queue_oldest``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A stale FTB fall-through that ends inside an op, or before ops already
       released, was not checked, so the next block decoded the op's upper
       half or delivered ops twice.
     - critical
     - The check stage raises an IFU redirect with a false hit when the
       not-taken end cuts an op or skips a parcel, and ends the entry after
       the last op. Ops are never released before the final prediction, so
       the second form of the case cannot occur.
     - ``top_review_s1``
   * - S2
     - An s3 override of the redirect target's block to the sequential path
       cleared the spill bit that the next block needed.
     - critical
     - The spill bit is kept with the FTQ index of its block, and an
       override of entry N drops only the bits of younger entries.
     - ``top_review_s2``
   * - S3
     - A walk that waited across an ASID switch was walked from the new
       ``satp`` and installed under the old ASID.
     - critical
     - Every walk request carries its own root PPN and ASID, and the walker
       must walk from that root.
     - ``top_review_s3``
   * - S4
     - A second redirect with all 64 entries live made the redirect-cycle
       fetch reuse the oldest uncommitted entry.
     - critical
     - With 64 entries live, the first block after a redirect waits for a
       commit before its FTQ write and before its early fetch passes F5.
     - ``ftq_full_queue``, ``top_review_s4``, ``top_review_s4_ifu``
   * - S5
     - A non-canonical jump target was cut to 50 bits and delivered as a
       valid address with the fault.
     - major
     - The full 64-bit redirect target is kept in a register and delivered
       as the faulting op's PC.
     - ``ftq_noncanonical``, ``top_review_s5``

Micro-op cache review
---------------------

The reviewer worked from the micro-op cache section of the IFU document and
its changes to the other documents, without the RTL. Cases U1 to U6 were all
accepted, U4 in part.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A line 1 filled with fusion on stayed valid after its block was
       refilled with fusion off and a flush dropped the new line 1, so the
       new line 0 and the old line 1 hit together and one op was never
       delivered.
     - critical
     - Each tag records the parcel of its line's first op, and a lookup
       joins the lines only when line 1 starts where line 0 ends.
     - ``top_uop_fusion`` (fusion toggled between fills of two-line blocks,
       with flushes near the fills; a flush exactly between the two line
       writes is sought by the stimulus but not observed)
   * - U2
     - One micro-op miss made the hits behind it wait in U3, so U1 refused
       later lookups and about two blocks in five went to the cache path
       for as long as the stream ran.
     - major
     - A lookup that U1 cannot take waits in a one-entry skid register,
       and F0 holds requests while it is full. Before the fix
       ``make test-top_perf_uop_aligned`` measured 6.39 ops per cycle with
       74.8% of the window's blocks from the micro-op cache, and after it
       7.97 with 99.6%.
     - ``top_perf_uop_aligned``, ``top_perf_uop_cross8k``, which print the
       share of blocks that entered F5 from U3
   * - U3
     - The delivery port's valid depended on the same cycle's F5
       completion, through the FTQ's final flag read, and the port has an
       output delay.
     - major
     - ``dlv_hold`` is a flop, set when an override names the released
       block before its prediction is final, which is known one cycle
       ahead.
     - ``a_early_held``, ``top_latency_uop``, ``make synth``
   * - U4
     - Hits on two-line blocks and on blocks whose first op is fused took 6
       cycles.
     - major
     - Two-line blocks: the data array is split into two banks by way bit
       2, line 1 is always filled into the other bank than line 0, and U1
       reads both lines at once, so such hits take 5 cycles. Fused first
       op: the check stage treats a pair as one op for the block end, so no
       prediction can end a block between its instructions, and the pair is
       released whole.
     - ``top_latency_uop`` (its loop-end target is a two-line block);
       ``a_no_split``, ``a_early_kept``; a fused first op at a hot target
       is reached only by the reworked ``top_latency_uop``, which is not yet
       on this branch
   * - U5
     - A fill's line write in the cycle of a ``fence.i`` could set a valid
       bit that the ``fence.i`` clears in the same cycle.
     - minor
     - A redirect with ``fence.i`` or ``sfence.vma``, or one that changes
       the context or the PMP settings, blocks the line write of its cycle
       and drops the rest of the fill. The specification says so, and the
       checker asserts that every line is invalid after a ``fence.i``.
     - ``a_uop_no_hit_after_clear``, ``top_smc``, ``top_fence_inflight``;
       ``top_uop_smc`` (a fill timed into the ``fence.i`` cycle is sought
       by the stimulus but not observed)
   * - U6
     - With 64 entries live at a redirect, the early release might read
       ``chk_written`` for the slot that still holds the old entry.
     - minor
     - The specification states that ``chk_written`` describes only the
       allocation that s1 wrote, so no release happens while the write is
       held. The checker asserts that a released block completes within
       two cycles.
     - ``a_early_completes``, ``top_review_s4``, ``top_full_queue``, run
       with the micro-op cache on, and ``top_uop_full_stall``

Release and path separation review
----------------------------------

The reviewer worked from the specification of the five-cycle release and of
the lookup verdict, without the RTL. Cases U7 to U11 were all accepted.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U7
     - A verdict named its request by FTQ pointer alone. When F5 raised an
       IFU redirect for entry 10 while U3 decided the old entry 11, the
       report could land on the new entry 11 that the redirect fetched, so
       it was served without a hit and F5 waited for it forever.
     - critical
     - A block that a kill removes in its report's cycle or earlier is not
       reported, and a report applies only to requests accepted before its
       cycle.
     - ``served_in_order`` and ``hit_in_order`` in the memory side's
       checker, in every top-level test; not yet run (no test aims a
       redirect at the cycle U3 decides the entry after it)
   * - U8
     - Turning ``CTRL.UOP_CACHE`` off emptied U3 without a report, and a
       request parked at that time became pending again when the bit was
       set, so it was never decided.
     - critical
     - A cycle with ``cfg.uop_cache`` 0 decides every pending request for
       good, and a decided request never becomes pending again.
     - ``top_uop_toggle``; a request parked at the toggle is not known to
       be reached
   * - U9
     - Parking made instruction cache misses follow one another. A parked
       request replayed only when it was the first waiting one, and a
       found block waiting in U3 held the verdicts behind it.
     - major
     - U1 reports a block that it does not find in the next cycle, and F2
       takes that report in the same cycle, so such a block is not parked
       when the two paths are in step. A parked request that has been
       decided replays as soon as it is ready, ahead of older waiting
       requests, so its misses overlap theirs.
     - ``top_pf_cold``, ``top_uop_paths``; the overlap is not measured
   * - U10
     - The prefetcher still reads the lines of blocks that hit in the
       micro-op cache.
     - minor
     - Not changed. The prefetcher has no port into the micro-op cache
       tags, and a prefetch never makes a block wait. The memory side's
       specification states the exception.
     - none
   * - U11
     - ``pf_req_ready`` could take the next block while the second line of
       a crossing block still needed P1.
     - minor
     - ``pf_req_ready`` stays low until the second line has left P1.
     - ``mem_prefetch``, ``top_pf_cold``; no test checks the second line
       of a crossing block

Local history review
--------------------

The reviewer worked from the local history section of the branch prediction
unit's document and the sections it depends on, without the RTL. Cases L1
to L7 were all accepted. L2 was found on the first version of the section,
whose tables were indexed by the branch address and always trained, and the
fix was in the section before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Every branch that missed at commit allocated, and the victim was a
       plain FIFO count, so 33 recurring branches thrashed 32 entries and no
       branch kept its own history.
     - critical
     - Only a branch that TAGE-SC mispredicted, or that is new to its slot,
       asks for an entry. An entry whose local direction was confident and
       right sets a ``useful`` bit, and an allocation examines one entry in
       turn, taking it only when that bit is clear and clearing it
       otherwise.
     - ``top_direction`` (20 branches); not yet run (more hard branches
       than entries)
   * - L2
     - Pattern table conflicts left a period-12 branch unconfident in one
       phase at any address, and 32 interleaved branches of periods 2 to 16
       abstained on 8.8% of predictions.
     - critical
     - The tables are indexed by the entry number instead of the address,
       train only when the sum is wrong or below 4, and are confident when
       the sum is not 0, so a conflict in one table is outvoted by the
       other.
     - ``top_direction`` (0.24%); not yet run (32 branches of random
       periods)
   * - L3
     - The s2 lookup added up to about 3.3 ns in series, past the 3.0 ns
       cycle.
     - critical
     - The lookup starts from the s2 registers (the FTB hit gates the slots
       after the address add and tag compares), and the training and
       restart paths were given a register each. With these, ``make
       synth-lvf_bpu`` meets the clock, the local lookup by 43 ps, so the
       carry-select address and the per-entry youngest-outcome register
       were not added.
     - ``make synth-lvf_bpu``
   * - L4
     - Training paired the meta of slot k with packet slot k, so a branch
       that moved to the other slot was trained with another branch's
       outcome.
     - major
     - The meta keeps each slot's branch flag and offset, and a slot trains
       the counters, ``choice`` and ``useful`` only when the packet's slot
       has the same offset.
     - not yet run (a block whose branch changes slots while it is in
       flight)
   * - L5
     - With ``cfg.tage`` clear and ``cfg.local_hist`` set, s3 could
       override for a local direction, against the rule that s3 never
       overrides for a direction with TAGE off.
     - minor
     - The local direction is used only while ``cfg.tage`` is also set, and
       the Overrides and Configuration sections name it.
     - ``bpu_history``, ``bpu_random``, ``bpu_reset`` (s3 equals s2 with
       TAGE off and LOCAL set)
   * - L6
     - The restart's ``cfi_pc``, the treatment of jump slots before the
       offset and the case of ``cfi_valid`` clear were not defined.
     - minor
     - The section defines ``cfi_pc``, counts a jump slot as a 0 like the
       global history, states the ``cfi_valid`` clear case and lists the
       restart fields among the ports.
     - not yet run (a reference model of the local history)
   * - L7
     - The stall at 40 outcomes capped a one-block loop's run-ahead below
       what the FTQ allows, and it was not said that it applies with
       ``CTRL.LOCAL`` clear.
     - minor
     - The threshold is 45, the most a 64-bit buffer allows (48 outcomes in
       flight at most), and the section says the stall applies while the
       local direction is disabled.
     - ``a_in_flight``, ``bpu_random`` seed 2 (s1 held by the stall)

Design review
=============

Reviewers outside the design worked concrete cases through the plan or a
specification, without the RTL, and kept only faults they could show. A case
marked "not yet run" has no test that reaches it, and its rule is in the
specification.

First review
------------

The architecture plan, reviewed before design work.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix, or reason for none         Covered by
====  ==============================  ========  ==============================  ==========================
R1    The redirect target fetch,      critical  That fetch is the marked send   ``ftq_early_send``,
      started in the redirect cycle,            of entry ``i + 1``, and         ``top_collide``, the
      is sent again when s1 writes              ``ifu_ptr`` advances with       model's duplicate-delivery
      its entry, so its ops are                 ``bpu_ptr`` when s1 writes it,  check
      delivered twice.                          also after IFU redirects.

R2    A branch released before s3     critical  Ops carry no prediction. The    ``ftq_pcr``,
      carries s1's direction, so a              back end reads the final one    ``top_collide``
      later s3 flip goes unnoticed              from the PC read ports, and no
      and wrong-path ops commit.                op leaves before s3.

R3    A block served by the micro-op  critical  Every block passes its spill    ``top_rvc_dense``,
      cache loses its last                      bit on in FTQ order on either   ``top_review_s2``,
      instruction's spill bit, so               path, and micro-op lines store  ``top_uop_paths``,
      the next block decodes the                it.                             ``top_uop_toggle``
      upper half as an op.

R4    A micro-op line filled with a   critical  Lines record their end and      ``top_uop_paths`` (a
      branch predicted taken hits               fills take the whole window.    branch that changes
      after the prediction changes,             Only a hit that reaches the     direction, blocks of more
      losing the ops after the                  predicted end kills the         than 8 ops)
      branch.                                   cache-path copy.

R5    A mispredict on a fused         critical  The FTQ maps such a mispredict  ``ftq_fused``,
      ``auipc``/``jalr`` applies at             to the jump's offset for        ``top_far_calls``
      the ``auipc``, so the return              truncation, repair and
      stack misses the call.                    training.

R6    A redirect into a full FTQ      critical  One entry is kept in reserve    ``ftq_full_queue``,
      makes the redirect-cycle fetch            for the first block after a     ``ftq8_full_queue``,
      write an entry still waiting              redirect, and writeback is      ``top_full_queue``,
      to commit.                                accepted only inside            ``top_full_stall``
                                                ``[commit_ptr, bpu_ptr)``.

R7    Lines cached in machine mode    critical  A 16-entry PMP checks both      ``mem_pmp``, ``top_pmp``,
      are fetched in supervisor mode            lines of every cache-path       ``top_pmp_cache_path``
      from a PMP-denied region                  window, and micro-op lines
      without a fault.                          carry the privilege.

R8    An address-specific             critical  It clears every non-global      ``a_uop_no_hit_after_clear``,
      ``sfence.vma`` inside a                   micro-op line of its ASID, or   ``top_uop_sfence``
      superpage leaves micro-op                 every line when it names no
      lines of that page hitting.               ASID.

R9    A call chain deeper than the    major     s1 stalls while the             ``ras_random``, the
      return stack overwrites an                speculative stack has no free   checker rule that no push
      uncommitted push.                         slot.                           lands on a live slot

R10   The NLP mispredicts every       critical  NLP entries carry a region      ``bpu_bench_aligned``,
      target across an 8 KiB                    state and keep their target in  ``bpu_bench_cross``,
      boundary and aliases heavily,             the FTB jump format (8 MiB      ``bpu_bench_scatter64k``,
      which puts the micro-op path              regions) and a 15-bit tag that  ``bpu_bench_scatter1m``,
      below 7.2 ops per cycle.                  includes ``pc[22:12]``, and     ``bpu_bench_pairs512k``,
                                                the uBTB allocates only for     ``bpu_nlp_region``,
                                                taken blocks the NLP got        ``top_perf_cache_cross8k``
                                                wrong.

R11   Boundaries, expansion and       major     Fusion has its own stage F4,    ``top_latency_cache`` (6
      fusion in one stage do not fit            and the check stage is F5.      cycles), ``make
      in 3.0 ns.                                                                synth-lvf_ifu``

R12   ``sfence.vma`` has to search    major     Valid, G and ASID bits of       ``a_uop_no_hit_after_clear``,
      the micro-op tag SRAM.                    micro-op lines are flops.       ``top_uop_sfence``

R13   A 256-bit history buffer lets   major     The global history buffer       ``bpu_full_restore``,
      a restore read bits that                  holds 512 bits.                 ``top_full_queue_oldest``
      younger blocks overwrote.
====  ==============================  ========  ==============================  ==========================

Second review
-------------

A second review of the plan.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix, or reason for none         Covered by
====  ==============================  ========  ==============================  ==========================
S1    A stale FTB fall-through that   critical  The check stage raises a        ``top_review_s1``
      ends inside an op is not                  false-hit IFU redirect when
      checked, so the next block                the not-taken end cuts an op
      decodes the op's upper half.              or skips a parcel, and ends
                                                the entry after the last op.

S2    An s3 override of the redirect  critical  The spill bit is kept with its  ``top_review_s2``
      target's block to the                     block's FTQ index, and an
      sequential path clears the                override of entry N drops only
      spill bit the next block                  younger entries' bits.
      needs.

S3    A walk waiting across an ASID   critical  Every walk request carries its  ``top_review_s3``
      switch is walked from the new             own root PPN and ASID, and the
      ``satp`` and installed under              walker walks from that root.
      the old ASID.

S4    A second redirect with 64       critical  With 64 entries live, the       ``ftq_full_queue``,
      entries live makes the                    first block after a redirect    ``top_review_s4``,
      redirect-cycle fetch reuse the            waits for a commit before its   ``top_review_s4_ifu``
      oldest uncommitted entry.                 FTQ write and before its early
                                                fetch passes F5.

S5    A non-canonical jump target is  major     The full 64-bit target is kept  ``ftq_noncanonical``,
      cut to 50 bits and delivered              in a register and delivered as  ``top_review_s5``
      as a valid address with the               the faulting op's PC.
      fault.
====  ==============================  ========  ==============================  ==========================

Micro-op cache review
---------------------

The micro-op cache section of the IFU document and its changes to the other
documents. Every case is accepted, U4 in part.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix, or reason for none         Covered by
====  ==============================  ========  ==============================  ==========================
U1    An old line 1 filled with       critical  Each tag records the parcel of  ``top_uop_fusion``; a
      fusion on hits with a new line            its line's first op, and a      flush between the two line
      0 filled with fusion off, and             lookup joins lines only when    writes is sought but not
      an op is lost.                            line 1 starts where line 0      observed
                                                ends.

U2    One micro-op miss makes later   major     A lookup that U1 cannot take    ``top_perf_uop_aligned``,
      hits wait in U3, so about two             waits in a one-entry skid       ``top_perf_uop_cross8k``,
      blocks in five go to the cache            register, and F0 holds          which print the share of
      path.                                     requests while it is full.      blocks from U3

U3    The delivery valid depends on   major     ``dlv_hold`` is a flop, set     ``a_early_held``,
      the same cycle's F5 completion            one cycle ahead when an         ``top_latency_uop``,
      through the FTQ final flag,               override names the released     ``make synth``
      and the port has an output                block before its prediction is
      delay.                                    final.

U4    Hits on two-line blocks and on  major     The data array has two banks    ``top_latency_uop``
      blocks whose first op is fused            by way bit 2, line 1 fills the  (two-line target),
      take 6 cycles.                            other bank, and U1 reads both   ``a_no_split``,
                                                at once. A fused pair is one    ``a_early_kept``; a fused
                                                op for the block end.           first op at a hot target
                                                                                is not yet run

U5    A fill's line write in a        minor     A redirect with ``fence.i``,    ``a_uop_no_hit_after_clear``,
      ``fence.i`` cycle can set a               ``sfence.vma``, or a context    ``top_smc``,
      valid bit the ``fence.i``                 or PMP change blocks that       ``top_fence_inflight``;
      clears.                                   cycle's line write and drops    ``top_uop_smc`` seeks a
                                                the fill.                       fill in the ``fence.i``
                                                                                cycle but does not observe
                                                                                it

U6    With 64 entries live at a       minor     ``chk_written`` describes only  ``a_early_completes``,
      redirect, the early release               the allocation s1 wrote, so no  ``top_review_s4`` and
      can read ``chk_written`` for              release happens while the       ``top_full_queue`` with
      the slot still holding the old            write is held.                  the micro-op cache on,
      entry.                                                                    ``top_uop_full_stall``
====  ==============================  ========  ==============================  ==========================

Release and path separation review
----------------------------------

The specification of the five-cycle release and of the lookup verdict.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix, or reason for none         Covered by
====  ==============================  ========  ==============================  ==========================
U7    A verdict names its request by  critical  A block killed in its report's  ``served_in_order`` and
      FTQ pointer alone, so it can              cycle or earlier is not         ``hit_in_order`` in every
      land on the new entry an IFU              reported, and a report applies  top-level test; not yet
      redirect fetched, and F5 waits            only to requests accepted       run (no test aims a
      forever.                                  before its cycle.               redirect at that cycle)

U8    Clearing ``CTRL.UOP_CACHE``     critical  A cycle with ``cfg.uop_cache``  ``top_uop_toggle``; a
      empties U3 without a report,              0 decides every pending         request parked at the
      and a parked request is never             request for good.               toggle is not known to be
      decided after the bit is set.                                             reached

U9    Parking serializes instruction  major     U1 reports a block it does not  ``top_pf_cold``,
      cache misses.                             find in the next cycle, and a   ``top_uop_paths``; the
                                                decided parked request replays  overlap is not measured
                                                as soon as it is ready, ahead
                                                of older ones.

U10   The prefetcher reads lines of   minor     None. The prefetcher has no     none
      blocks that hit in the                    port into the micro-op tags
      micro-op cache.                           and never makes a block wait.
                                                The memory side's
                                                specification states it.

U11   ``pf_req_ready`` can take the   minor     ``pf_req_ready`` stays low      ``mem_prefetch`` (crossing
      next block while a crossing               until the second line has left  blocks in cold lines,
      block's second line still                 P1.                             both lines read),
      needs P1.                                                                 ``top_pf_cold``
====  ==============================  ========  ==============================  ==========================

Local history review
--------------------

The local history section of the branch prediction unit's document and the
sections it depends on.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix, or reason for none         Covered by
====  ==============================  ========  ==============================  ==========================
L1    Every branch that misses at     critical  Only a branch TAGE-SC           ``top_direction`` (20
      commit allocates with a FIFO              mispredicted, or new to its     branches); not yet run
      victim, so 33 recurring                   slot, allocates. A confident    with more hard branches
      branches thrash 32 entries.               right local direction sets      than entries
                                                ``useful``, and an allocation
                                                takes the next entry only when
                                                ``useful`` is clear, else
                                                clears it.

L2    Pattern table conflicts leave   critical  Tables are indexed by entry     ``top_direction`` (0.24%);
      32 interleaved branches                   number, train when the sum is   not yet run with 32
      unconfident on 8.8% of                    wrong or below 4, and are       branches of random periods
      predictions.                              confident when it is not 0.

L3    The s2 lookup adds up to about  critical  The lookup starts from the s2   ``make synth-lvf_bpu``
      3.3 ns in series, past the 3.0            registers, and training and     meets the clock, the local
      ns cycle.                                 restart each get a register.    lookup by 43 ps

L4    Training pairs the meta of      major     The meta keeps each slot's      not yet run (a branch that
      slot k with packet slot k, so             branch flag and offset, and a   changes slots in flight)
      a branch that changes slots               slot trains only when the
      trains with another's outcome.            packet's slot has the same
                                                offset.

L5    With ``cfg.tage`` clear and     minor     The local direction is used     ``bpu_history``,
      ``cfg.local_hist`` set, s3 can            only while ``cfg.tage`` is      ``bpu_random``,
      override for a local                      also set.                       ``bpu_reset`` (s3 equals
      direction.                                                                s2 with TAGE off and LOCAL
                                                                                set)

L6    The restart's ``cfi_pc``, jump  minor     The section defines             ``local_random`` and
      slots before the offset and a             ``cfi_pc``, counts a jump slot  ``local_inflight``
      clear ``cfi_valid`` are                   as a 0 and states the           against the local
      undefined.                                ``cfi_valid`` clear case.       history's model

L7    The stall at 40 outcomes caps   minor     The threshold is 45, the most   ``a_in_flight``,
      a one-block loop's run-ahead.             a 64-bit buffer allows, also    ``bpu_random`` seed 2
                                                with ``CTRL.LOCAL`` clear.
====  ==============================  ========  ==============================  ==========================

Design review
=============

Reviewers worked concrete cases through the plan or a specification, without
the RTL, and kept only faults they could show: R and S from two reviews of
the architecture plan, U1 to U6 of the micro-op cache section of the IFU
document (U4 accepted in part), U7 to U11 of the five-cycle release and
lookup verdict, and L1 to L7 of the local history section of the branch
prediction unit's document. A case marked "not yet run" has no test that
reaches it.

====  ==============================  ========  ==============================  ==========================
Case  Failing case                    Severity  Fix                             Covered by
====  ==============================  ========  ==============================  ==========================
R1    The redirect target fetch,      critical  It is the marked send of entry  ``ftq_early_send``,
      started in the redirect cycle,            ``i + 1``, and ``ifu_ptr``      ``top_collide``, the
      is sent again when s1 writes              advances with ``bpu_ptr`` when  model's duplicate-delivery
      its entry, so its ops arrive              s1 writes it, also after IFU    check
      twice.                                    redirects.

R2    A branch released before s3     critical  Ops carry no prediction. The    ``ftq_pcr``,
      carries s1's direction, so                back end reads the final one    ``top_collide``
      wrong-path ops commit after an            from the PC read ports, and no
      s3 flip.                                  op leaves before s3.

R3    A micro-op cache block loses    critical  Every block passes its spill    ``top_rvc_dense``,
      its last instruction's spill              bit on in FTQ order on either   ``top_review_s2``,
      bit, so the next block decodes            path, and micro-op lines store  ``top_uop_paths``,
      the upper half as an op.                  it.                             ``top_uop_toggle``

R4    A micro-op line filled past a   critical  Lines record their end, fills   ``top_uop_paths`` (a
      taken branch hits after the               take the whole window, and      branch that changes
      prediction changes and loses              only a hit reaching the         direction, blocks over 8
      the later ops.                            predicted end kills the         ops)
                                                cache-path copy.

R5    A mispredict on a fused         critical  The FTQ maps it to the jump's   ``ftq_fused``,
      ``auipc``/``jalr`` applies at             offset for truncation, repair   ``top_far_calls``
      the ``auipc``, so the return              and training.
      stack misses the call.

R6    A redirect into a full FTQ      critical  One entry is reserved for the   ``ftq_full_queue``,
      makes the redirect-cycle fetch            first block after a redirect,   ``ftq8_full_queue``,
      overwrite an uncommitted                  and writeback is accepted only  ``top_full_queue``,
      entry.                                    inside ``[commit_ptr,           ``top_full_stall``
                                                bpu_ptr)``.

R7    Lines cached in machine mode    critical  A 16-entry PMP checks both      ``mem_pmp``, ``top_pmp``,
      are fetched in supervisor mode            lines of every cache-path       ``top_pmp_cache_path``
      from a PMP-denied region.                 window, and micro-op lines
                                                carry the privilege.

R8    An address-specific             critical  It clears every non-global      ``a_uop_no_hit_after_clear``,
      ``sfence.vma`` inside a                   micro-op line of its ASID, or   ``top_uop_sfence``
      superpage leaves that page's              every line without an ASID.
      micro-op lines hitting.

R9    A call chain deeper than the    major     s1 stalls while the             ``ras_random``, the
      return stack overwrites an                speculative stack has no free   checker rule that no push
      uncommitted push.                         slot.                           lands on a live slot

R10   The NLP mispredicts targets     critical  NLP entries carry a region      ``bpu_bench_aligned``,
      across 8 KiB boundaries and               state, a target in the FTB      ``bpu_bench_cross``,
      aliases, keeping the micro-op             jump format (8 MiB regions)     ``bpu_bench_scatter64k``,
      path below 7.2 ops per cycle.             and a 15-bit tag with           ``bpu_bench_scatter1m``,
                                                ``pc[22:12]``. The uBTB         ``bpu_bench_pairs512k``,
                                                allocates only for taken        ``bpu_nlp_region``,
                                                blocks the NLP got wrong.       ``top_perf_cache_cross8k``

R11   Boundaries, expansion and       major     Fusion has its own stage F4,    ``top_latency_cache`` (6
      fusion in one stage exceed 3.0            and the check stage is F5.      cycles), ``make
      ns.                                                                       synth-lvf_ifu``

R12   ``sfence.vma`` must search the  major     Valid, G and ASID bits of       ``a_uop_no_hit_after_clear``,
      micro-op tag SRAM.                        micro-op lines are flops.       ``top_uop_sfence``

R13   With a 256-bit history buffer   major     The global history buffer       ``bpu_full_restore``,
      a restore reads bits younger              holds 512 bits.                 ``top_full_queue_oldest``
      blocks overwrote.

S1    A stale FTB fall-through        critical  The check stage raises a        ``top_review_s1``
      ending inside an op is not                false-hit IFU redirect when
      checked, so the next block                the not-taken end cuts an op
      decodes the op's upper half.              or skips a parcel, and ends
                                                the entry after the last op.

S2    An s3 override of the redirect  critical  The spill bit is kept with its  ``top_review_s2``
      target's block to the                     block's FTQ index, and an
      sequential path clears the                override of entry N drops only
      spill bit the next block                  younger entries' bits.
      needs.

S3    A walk waiting across an ASID   critical  Every walk request carries its  ``top_review_s3``
      switch uses the new ``satp``              own root PPN and ASID.
      and installs under the old
      ASID.

S4    A second redirect with 64       critical  With 64 entries live, the       ``ftq_full_queue``,
      entries live makes the                    first block after a redirect    ``top_review_s4``,
      redirect-cycle fetch reuse the            waits for a commit before its   ``top_review_s4_ifu``
      oldest uncommitted entry.                 FTQ write and before its early
                                                fetch passes F5.

S5    A non-canonical jump target is  major     The full 64-bit target is kept  ``ftq_noncanonical``,
      cut to 50 bits and delivered              in a register and delivered as  ``top_review_s5``
      as a valid address with the               the faulting op's PC.
      fault.

U1    An old line 1 filled with       critical  Each tag records its first      ``top_uop_fusion``; a
      fusion on hits with a new line            op's parcel, and a lookup       flush between the two line
      0 filled with fusion off, and             joins lines only when line 1    writes is sought but not
      an op is lost.                            starts where line 0 ends.       observed

U2    One micro-op miss makes later   major     A lookup that U1 cannot take    ``top_perf_uop_aligned``,
      hits wait in U3, sending about            waits in a one-entry skid       ``top_perf_uop_cross8k``
      two blocks in five down the               register, and F0 holds          (share of blocks from U3)
      cache path.                               requests while it is full.

U3    The delivery valid depends on   major     ``dlv_hold`` is a flop, set a   ``a_early_held``,
      same-cycle F5 completion                  cycle ahead when an override    ``top_latency_uop``,
      through the FTQ final flag,               names the released block        ``make synth``
      despite the port's output                 before its prediction is
      delay.                                    final.

U4    Hits on two-line blocks and on  major     The data array has two banks    ``top_latency_uop``
      blocks starting with a fused              by way bit 2, line 1 fills the  (two-line target),
      op take 6 cycles.                         other bank, and U1 reads both   ``a_no_split``,
                                                at once. A fused pair is one    ``a_early_kept``; a fused
                                                op for the block end.           first op at a hot target
                                                                                is not yet run

U5    A fill's line write in a        minor     A redirect with ``fence.i``,    ``a_uop_no_hit_after_clear``,
      ``fence.i`` cycle can set a               ``sfence.vma``, or a context    ``top_smc``,
      valid bit the ``fence.i``                 or PMP change blocks that       ``top_fence_inflight``;
      clears.                                   cycle's line write and drops    ``top_uop_smc`` seeks but
                                                the fill.                       does not observe a fill in
                                                                                the ``fence.i`` cycle

U6    With 64 entries live at a       minor     ``chk_written`` describes only  ``a_early_completes``,
      redirect, the early release               the allocation s1 wrote, so no  ``top_review_s4``,
      can read ``chk_written`` of               release happens while the       ``top_full_queue`` with
      the slot still holding the old            write is held.                  the micro-op cache on,
      entry.                                                                    ``top_uop_full_stall``

U7    A verdict names its request     critical  A block killed in or before     ``served_in_order`` and
      only by FTQ pointer, so it can            its report's cycle is not       ``hit_in_order`` in every
      hit an IFU redirect's new                 reported, and a report applies  top-level test; not yet
      entry and stall F5 forever.               only to requests accepted       run (no test aims a
                                                before its cycle.               redirect at that cycle)

U8    Clearing ``CTRL.UOP_CACHE``     critical  A cycle with ``cfg.uop_cache``  ``top_uop_toggle``; a
      empties U3 without a report,              0 decides every pending         request parked at the
      so a parked request is never              request for good.               toggle is not known to be
      decided.                                                                  reached

U9    Parking serializes instruction  major     U1 reports a block it does not  ``top_pf_cold``,
      cache misses.                             find in the next cycle, and a   ``top_uop_paths``; overlap
                                                decided parked request replays  not measured
                                                when ready, before older ones.

U10   The prefetcher reads lines of   minor     None. The prefetcher has no     none
      blocks that hit in the                    port into the micro-op tags
      micro-op cache.                           and never delays a block.

U11   ``pf_req_ready`` can take the   minor     ``pf_req_ready`` stays low      ``mem_prefetch`` (crossing
      next block while a crossing               until the second line has left  blocks in cold lines),
      block's second line still                 P1.                             ``top_pf_cold``
      needs P1.

L1    Every branch missing at commit  critical  Only a branch TAGE-SC           ``top_direction`` (20
      allocates with a FIFO victim,             mispredicted, or new to its     branches); not yet run
      so 33 recurring branches                  slot, allocates. A confident    with more hard branches
      thrash 32 entries.                        right local direction sets      than entries
                                                ``useful``, and an allocation
                                                takes the next entry only when
                                                ``useful`` is clear, else
                                                clears it.

L2    Pattern table conflicts leave   critical  Tables are indexed by entry     ``top_direction`` (0.24%);
      32 interleaved branches                   number, train when the sum is   not yet run with 32
      unconfident on 8.8% of                    wrong or below 4, and are       branches of random periods
      predictions.                              confident when it is not 0.

L3    The s2 lookup adds up to about  critical  Each entry keeps its 16         ``make synth-lvf_bpu``
      3.3 ns in series, past the 3.0            youngest outcomes in a          meets the clock, the local
      ns cycle.                                 register, both carries of the   lookup by 286 ps
                                                slot address are matched, and
                                                training and restart each get
                                                a register.

L4    Training pairs slot k's meta    major     The meta keeps each slot's      not yet run (a branch that
      with packet slot k, so a                  branch flag and offset, and a   changes slots in flight)
      branch that changes slots                 slot trains only when the
      trains with another outcome.              packet's slot has the same
                                                offset.

L5    With ``cfg.tage`` clear and     minor     The local direction is used     ``bpu_history``,
      ``cfg.local_hist`` set, s3 can            only while ``cfg.tage`` is      ``bpu_random``,
      override for a local                      also set.                       ``bpu_reset`` (s3 equals
      direction.                                                                s2 with TAGE off and LOCAL
                                                                                set)

L6    The restart's ``cfi_pc``, jump  minor     The section defines             ``local_random`` and
      slots before the offset and a             ``cfi_pc``, counts a jump slot  ``local_inflight`` against
      clear ``cfi_valid`` are                   as a 0 and states the           the local history's model
      undefined.                                ``cfi_valid`` clear case.

L7    The stall at 40 outcomes caps   minor     The threshold is 45, the most   ``a_in_flight``,
      a one-block loop's run-ahead.             a 64-bit buffer allows, also    ``local_inflight``
                                                with ``CTRL.LOCAL`` clear.
====  ==============================  ========  ==============================  ==========================

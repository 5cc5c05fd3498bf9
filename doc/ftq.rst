Fetch target queue
==================

The fetch target queue (FTQ, ``lvf_ftq``) holds up to 64 predicted fetch
blocks between the BPU and the IFU, in queues indexed by one pointer. An entry
is live from the cycle after s1 writes it until it is consumed or a redirect
or override kills it. The fetch targets (``block_pred_t``), redirect snapshots
(``bpu_snapshot_t``), predecode results (``pd_block_t``), per-offset commit
state and the hit, sent, final and resolution flags are flops, and the
predictor entries (``ftb_entry_t``) and meta are in two ``lvf_sram_1r1w``.

``ENTRIES`` (64, or 8 in the proofs) is a power of two from 4 to 64, and
unused upper index bits are zero.

Ports
-----

======================================== ============================================================
Port                                     Meaning
======================================== ============================================================
``bpu`` (``lvf_bpu_ftq_if.ftq``)         s1 enqueue, s2 and s3 results, kill, restart
``ifu`` (``lvf_ftq_ifu_if.ftq``)         fetch request, flush, check read, writeback
``commit`` (``lvf_ftq_commit_if.ftq``)   head entry and consume
``be_redirect``                          back-end redirect
``cm_valid``, ``cm_ptr``, ``cm_offset``  eight commit lanes, program order
``pcr_idx``                              four PC read indices
``pcr_*`` (out)                          ``pcr_start_pc``, ``pcr_taken_valid``, ``pcr_taken_offset``,
                                         ``pcr_next_pc``
``pf_req_*``                             ``pf_req_valid``, ``pf_req_ptr``, ``pf_req_start_pc`` out,
                                         ``pf_req_ready`` in
======================================== ============================================================

Pointers
--------

Each pointer is a ``ftq_ptr_t`` (wrap flag and index) and resets to 0. The
older pointer is nearer ``commit_ptr``. The live count, ``bpu_ptr`` minus
``commit_ptr``, is 0 to 64. In every cycle ``commit_ptr <= ifu_wb_ptr <=
ifu_ptr <= pf_ptr <= bpu_ptr``.

================ ==================================== ================================================
Pointer          Next entry to be                     Advances on
================ ==================================== ================================================
``bpu_ptr``      written by s1 (``bpu.enq_ptr``)      an s1 enqueue
``pf_ptr``       offered to the prefetcher            a prefetch handshake, or with ``ifu_ptr`` when
                                                      it passes
``ifu_ptr``      sent to fetch (``ifu.req_ptr``)      a request handshake, or with ``bpu_ptr`` under
                                                      ``early_sent``
``ifu_wb_ptr``   written back                         an accepted writeback, to ``wb_ptr + 1``
``commit_ptr``   consumed (``commit.head_ptr``)       ``head_consume`` with ``head_valid``
================ ==================================== ================================================

One entry is reserved for the first block after a redirect:

``enq_ready = (live < 63) or (early_sent and live < 64)``

``early_sent`` is set by a back-end or IFU redirect, which fetches the entry
at ``bpu_ptr`` at once, and cleared by the next enqueue or override.

Full queue
~~~~~~~~~~

When 64 entries are live at a redirect of the youngest one, ``enq_ready`` and
the early fetch's ``chk_written`` stay low until the oldest entry is consumed,
and the IFU holds that fetch at F5.

Normal operation
----------------

Updates show in the next cycle. An enqueue (``enq_valid`` and ``enq_ready``)
writes ``enq_pred`` and ``enq_snapshot`` at ``bpu_ptr`` and clears its state
(offsets empty, miss, not final, not sent unless ``early_sent``).
``enq_ready`` depends on flops only.

An ``s2_valid`` or ``s3_valid`` result for a live entry writes its prediction
and predictor entry (s3's when both are valid in one cycle, and s2's predictor
entry and hit state are then dropped), and s3 also the meta and the final
flag. The hit state follows ``pred.ftb_hit`` of the writer unless the IFU
marked a false hit.

``req_valid`` is high while ``ifu_ptr`` is older than ``bpu_ptr`` and its
entry is not sent. ``pf_req_valid`` is high while ``pf_ptr`` is older than
``bpu_ptr`` (see the memory side's document, Prefetcher).

Request registers
~~~~~~~~~~~~~~~~~

The fetch and prefetch requests leave registers, because the micro-op cache
looks the fetch request up in the cycle it arrives. Each register is loaded
with its pointer's next entry: the entry after the pointer when the request
is taken, else the same entry. A write of the cycle to that slot (enqueue,
s2 or s3 result) is passed through in the queue's write order. Any other move
of a pointer puts it on ``bpu_ptr``, where nothing is pending until s1 writes
the slot, and that write is passed through.

=================== ========================================================
Register            Holds
=================== ========================================================
``req_valid``       ``ifu_ptr`` older than ``bpu_ptr`` and its entry not sent
``req_start_pc``    start PC of the entry at ``ifu_ptr``
``pf_req_valid``    ``pf_ptr`` older than ``bpu_ptr``
``pf_req_start_pc`` start PC of the entry at ``pf_ptr``
=================== ========================================================

``req_ptr`` and ``pf_req_ptr`` are the pointer registers. The checker
compares each register with the queue read at its pointer in every cycle.

Check read
~~~~~~~~~~

The check stage drives ``chk_ptr`` and reads, from flops, ``chk_pred``,
``chk_ras_top`` (the snapshot's ``ras_top``), ``chk_written`` (``chk_ptr`` in
[``commit_ptr``, ``bpu_ptr``)) and ``chk_final`` (written, and s3 or a
redirect has written the entry).

The IFU drives the writeback from a register, in the cycle after its check
stage completes the block. A writeback (``wb_valid``) is accepted when
``wb_ptr`` is in [``commit_ptr``, ``ifu_ptr``) and no back-end redirect of an
older entry or override of the cycle kills it. It stores ``wb_pd``, marks the
offsets in ``wb_op_valid`` valid and the others empty, records
``wb_false_hit`` and moves ``ifu_wb_ptr`` to ``wb_ptr + 1``. With
``wb_redirect`` it is an IFU redirect.

An op that the IFU released early can reach the back end in the cycle before
the writeback, so commit lanes and a back-end redirect may name the entry in
the writeback cycle. The lanes then mark their offsets committed, and a
back-end redirect of the entry takes the writeback first and truncates the
offsets it wrote, with ``wb_pd`` in place of the stored predecode results.

Commit
~~~~~~

Each lane with ``cm_valid`` commits a valid offset ``cm_offset`` of entry
``cm_ptr`` (index bits). The entry at ``commit_ptr`` is complete when it is
older than ``ifu_wb_ptr`` and has no valid offset, and the FTQ then raises
``head_valid`` (one cycle after the last lane at the earliest) with these
fields:

============================================ ========================================================
Field                                        Content
============================================ ========================================================
``head_has_ops``                             an offset is committed
``head_pred``                                current prediction
``head_ftb_hit``, ``head_ftb_entry``         FTB entry and hit (high also on a false hit) of the
                                             last s2 or s3 result that wrote them, or 0 when none
                                             did. An s2 result in the cycle of an s3 result writes
                                             neither.
``head_meta``                                s3 meta, or zero
``head_snapshot``, ``head_pd``               snapshot, predecode results
``head_false_hit``                           hit state is false hit
``head_mispredict``                          per offset, set at the resolved offset of each
                                             mispredict or IFU redirect kept
``head_resolved*``                           taken, offset and target of the last redirect
============================================ ========================================================

One entry can be consumed per cycle, and an SRAM write to the slot being read
delays ``head_valid`` one cycle.

PC read ports
~~~~~~~~~~~~~

Each port registers ``pcr_idx`` and reads the fetch targets in the next cycle,
including every write of the index cycle. Data for an entry that is not live
is undefined.

Overrides
---------

An ``s3_override`` or ``s2_override`` of live entry ``k`` writes its
prediction, sets ``bpu_ptr`` to ``k + 1``, pulls ``ifu_ptr``, ``pf_ptr`` and
``ifu_wb_ptr`` back to ``k + 1`` when they are further on, and flushes with
``valid`` 1, ``backend`` 0, ``refetch`` 0 and ``ptr`` ``k``. The fetch of
``k`` goes on. Only a back-end flush defines ``target``, and while ``valid``
is low the other flush fields are undefined.

Redirects
---------

For a back-end redirect at (``i``, ``o``) or an IFU redirect at ``wb_offset``,
cycle 0 being the writeback cycle for the latter, the FTQ in cycle 0 raises
``bpu.kill``, takes ``o + 2`` as the resolved offset of a mispredict on a
fused jump (``pd.fused_jump[o]``, ``o`` at most 13), updates the entry, moves
``bpu_ptr``, ``pf_ptr``, ``ifu_ptr`` and ``ifu_wb_ptr`` to the next entry and
sets ``early_sent``.

============== ============== ====================== ====================== ============= ==========
Redirect       Offsets kept   ``taken``,             ``fall_through``       ``next_pc``   Mispredict
                              ``taken_offset``
============== ============== ====================== ====================== ============= ==========
mispredict     through        ``taken``, resolved    resolved plus op       ``target``    set
               resolved                              parcels
back-end flush before ``o``   0, ``o``               ``o``                  ``target``    none
IFU redirect   through        ``wb_taken``, resolved resolved plus op       ``wb_target`` set
               resolved                              parcels
============== ============== ====================== ====================== ============= ==========

``taken_is_rvc`` becomes the predecode RVC flag at the resolved offset.
Offsets not kept become empty and lose their mispredict bits, and an IFU
redirect applies the mask to the commit state it writes. Start PC, FTB hit and
slots are unchanged. The final flag is set, and the resolution records the
taken flag, the resolved offset (``o`` for a flush) and the target cut to 50
bits.

A back-end redirect flushes in cycle 0 with ``valid`` 1, ``backend`` 1,
``ptr`` ``i``, ``refetch`` 1 and ``target[49:0]``. ``target_fault`` and
``target_cause`` (1 in bare or machine mode, else 12) mark a target that is
not canonical for the new context (see the interface specification, Delivery).

An IFU redirect sends no flush. Both kinds restart the BPU in cycle 1 from
registers with ``backend``, ``ptr``, ``target``, the entry's ``snapshot`` and
updated ``pred``, the resolved offset as ``cfi_offset``, ``cfi_pc`` =
``start_pc + 2 * cfi_offset``, ``cfi_taken`` = ``taken``, and ``cfi_kind``,
``cfi_is_call``, ``cfi_is_ret`` and ``cfi_is_rvc`` from the predecode results
(``wb_pd`` for an IFU redirect). ``cfi_valid`` is set when a mispredict or IFU
redirect resolves on a control-flow instruction.

Priority in one cycle
~~~~~~~~~~~~~~~~~~~~~

========================================== ==========================================================
Events                                     Outcome
========================================== ==========================================================
back-end redirect ``i``, writeback ``j``   accepted without its redirect when ``j`` is older than
                                           ``i`` or equal, else dropped
override ``k``, writeback ``j``            ``j`` younger than ``k``: dropped. Otherwise accepted, and
                                           its redirect beats the override.
redirect, s2 or s3 results                 Overrides and results for younger entries are dropped. One
                                           for the redirected entry writes only predictor entry, hit
                                           state and meta, and older ones are written, an override
                                           without its prediction or final flag.
s3 override, s2 result                     The s2 result is dropped
redirect or override, enqueue              The enqueue is dropped
redirect or override, request              Pointers take the redirect value. A request for a younger
                                           entry is void.
redirect, commit lanes                     All take effect, truncation wins on a shared offset
========================================== ==========================================================

A back-end redirect must name an entry in [``commit_ptr``, ``ifu_wb_ptr``), or
the entry at ``ifu_wb_ptr`` in the cycle of its writeback.
One that names an entry that is not live is ignored, with any IFU redirect of
its cycle.

Reset
-----

All control state is reset and the data arrays are not. In reset no handshake,
``kill`` or flush is offered. The BPU writes the first entry at ``boot_pc``.

``lvf_ftq_checker`` asserts these rules, and the formal proofs assume the
neighbours' handshake rules.

Limitations
-----------

If the IFU writes back the oldest entry a second time while all 64 entries
are written back, the FTQ moves ``ifu_wb_ptr`` back to the entry after it.
The IFU never does this, the ``ftq`` proof assumes it does not, and
``lvf_ftq_checker`` asserts it in simulation.

Lavenham-FE microarchitecture
=============================

The front end is decoupled. The branch prediction unit (BPU) runs ahead and
writes one fetch block per cycle into the fetch target queue (FTQ). The IFU
reads blocks from the FTQ in order, fetches them through the ITLB and the
instruction cache, predecodes and checks them, and places their ops in the
instruction buffer (IBuffer), which delivers up to eight per cycle. Commits
from the back end retire FTQ entries, and the commit unit trains every
predictor once per block.

This document describes how the units work together. The ports and registers
are specified in the interface document, and each unit has its own section
in this folder.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - BPU
     - ``lvf_bpu``, ``lvf_bpu_history``, ``lvf_nlp``, ``lvf_ubtb``,
       ``lvf_ftb``, ``lvf_bimodal``, ``lvf_ras``, ``lvf_ittage``
     - s0 to s3 prediction, one block per cycle, global and path history
       with a snapshot per FTQ entry
   * - FTQ
     - ``lvf_ftq`` and one module per sub-queue
     - 64 entries, pointers, redirect handling, PC read ports
   * - Commit and update
     - ``lvf_commit``
     - block commit, FTB entry build, one training packet per block
   * - Memory side
     - ``lvf_fetch_mem``, ``lvf_itlb``, ``lvf_pmp``, ``lvf_icache``,
       ``lvf_icache_mshr``, ``lvf_axi_read``
     - translation, protection, 64 KiB cache, four MSHRs, AXI reads
   * - IFU
     - ``lvf_ifu``, ``lvf_predecode``, ``lvf_rvc_expand``, ``lvf_fusion``,
       ``lvf_ifu_check``, ``lvf_fetch_merge``
     - F0 to F5, predecode, expansion, fusion, check, IFU redirects, merge
       of the two fetch paths
   * - Micro-op cache
     - ``lvf_uop_cache`` and its pieces
     - 2,048 ops in 256 lines, lookup U0 to U3, fill, invalidation
   * - IBuffer
     - ``lvf_ibuf``
     - 48 entries, 16 in, 8 out, delivery register
   * - Registers
     - ``lvf_regs``, ``lvf_regs_counters``
     - APB slave, configuration, status, performance counters

Units are connected through the interfaces in ``rtl/if``. Types and widths
shared by more than one unit are in ``lvf_pkg``, and the predictor state that
the FTQ stores without reading it is in ``lvf_bpu_pkg``.

Fetch blocks
------------

A block starts at any 2-byte aligned PC and holds the instructions whose first
parcel lies in the next 32 bytes, so a fetch reads a 34-byte window. A block's
prediction (``block_pred_t``) ends it in one of two ways:

* Taken: a control-flow instruction at ``taken_offset`` is predicted taken.
  The block holds the ops that start at or before that parcel, and the next
  block starts at ``next_pc``.
* Not taken: the block holds the ops that start before parcel
  ``min(fall_through, 16)``, and the next block starts at
  ``start_pc + 2 * fall_through``. Without an FTB hit, ``fall_through`` is 16.
  It is never 0, so every block holds at least its first parcel.

When the last op of a not-taken block with ``fall_through`` 16 starts at parcel
15 and is 4 bytes long, it spills into the next block. Every block passes a
spill bit to the next block in FTQ order, whichever path serves it, and the
next block skips its first parcel when the bit is set and it starts exactly 32
bytes after the spilling block. The IFU keeps the spill bit with the FTQ index
of the block that produced it. An override of entry N drops only the bits of
entries younger than N, and N's own bit stays valid, because the next block
after N is sequential whenever N is predicted not taken.

FTQ
---

Pointers
~~~~~~~~

The FTQ has five pointers with wrap flags. ``bpu_ptr`` is the next entry the
BPU writes, ``pf_ptr`` the next the prefetcher probes, ``ifu_ptr`` the next
sent to fetch, ``ifu_wb_ptr`` the next the check stage writes back, and
``commit_ptr`` the next to commit. The order ``commit_ptr <= ifu_wb_ptr <=
ifu_ptr <= bpu_ptr`` holds in every cycle, with ``pf_ptr`` between ``ifu_ptr``
and ``bpu_ptr``.

One entry is kept in reserve. The BPU enqueues only while fewer than 63
entries are live, and the first block after a redirect may take the 64th. If
all 64 entries are live when a redirect arrives, which can happen when the
first block after an earlier redirect took the reserve, the FTQ holds that
block's write, and the IFU holds its early fetch at F5, until a commit frees
the entry. No entry is ever written before it has committed.

Sub-queues and state
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Queue
     - Written by
     - Content
   * - fetch targets
     - s1, s2 and s3
     - ``block_pred_t``
   * - redirect snapshots
     - s1
     - ``bpu_snapshot_t``, the predictor state before the block
   * - predecode results
     - check stage
     - ``pd_block_t``
   * - predictor entries
     - s2 and s3
     - ``ftb_entry_t`` as predicted, and whether the FTB hit
   * - predictor meta
     - s3
     - ``bpu_meta_t``
   * - commit state
     - check stage, redirects, commit lanes
     - per offset: empty, valid or committed
   * - hit state
     - s2, s3, check stage
     - hit, false hit or miss
   * - sent state
     - IFU requests, redirects
     - whether the entry has been sent to fetch
   * - resolution
     - back-end redirects, IFU redirects
     - mispredict bits per offset, resolved taken offset and target

Queues with more than one read port are flop arrays.

Enqueue and overrides
~~~~~~~~~~~~~~~~~~~~~

s1 writes the entry at ``bpu_ptr`` with its prediction and snapshot. s2 and s3
write the same entry again one and two cycles later with their prediction,
FTB entry and meta. When s2 or s3 disagrees with the earlier stage, it flags an
override: the FTQ rewrites the entry's end and next PC, sets ``bpu_ptr`` to the
entry after it, moves ``ifu_ptr`` back to that entry if it was further on, and
kills the fetch of every younger entry. The overridden entry keeps its start
PC and its own fetch goes on, because the check stage reads the entry's
current prediction from the FTQ.

Redirects
~~~~~~~~~

A back-end redirect arrives in cycle 0. In that cycle the FTQ:

* sends a flush to the fetch side with ``backend`` set, which kills every
  fetch in flight, the IBuffer and the delivery register, and carries the
  target for the redirect-cycle fetch,
* kills every BPU stage,
* truncates entry ``i`` after the offset (mispredict) or at it (flush) and
  records the resolution,
* sets ``bpu_ptr``, ``pf_ptr``, ``ifu_ptr`` and ``ifu_wb_ptr`` to ``i + 1`` and
  marks entry ``i + 1`` as already sent.

In cycle 1 the FTQ sends the BPU a restart with the target, entry ``i``'s
snapshot and prediction, and the redirecting instruction's offset, direction
and kind. The BPU restores its history and return stack from these and runs
s0 on the target in the same cycle. In cycle 2 s1 writes entry ``i + 1``, and
``ifu_ptr`` advances with ``bpu_ptr`` without a second send.

The IFU fetches the target in cycle 0 as entry ``i + 1``. That block's
prediction joins from s1 in cycle 2, well before it reaches the check stage.

An IFU redirect is raised by the check stage for entry ``j``. It is handled the
same way, except that the IFU starts the fetch of the target itself in the
same cycle and kills only its stages that hold entries younger than ``j``. The
IBuffer keeps its ops.

A mispredict on a fused pair whose second instruction is a jump is mapped to
the jump's own offset (``offset + 2``) for truncation, the resolved taken
offset, history and return-stack repair and training. Commit and flush keep
the pair's first offset.

Priority in one cycle is back-end redirect, then IFU redirect, then s3
override, then s2 override. The lower ones are dropped.

A redirect target that is not canonical for the new context makes the flush
carry ``target_fault``. The IFU then delivers one op at the target with the
fault, and the delivery stage shows the full 64-bit target from a register
loaded on every back-end redirect.

Writebacks and requests
~~~~~~~~~~~~~~~~~~~~~~~

The FTQ accepts a writeback only for an entry that has been sent, inside
[``commit_ptr``, ``ifu_ptr``), so the IFU waits for ``chk_written`` before it
writes an entry back, and an override drops a writeback of a younger entry in
the same cycle. A request that the IFU accepts in a flush cycle is dropped by
the IFU when its pointer is younger than the flush pointer, and so is a
request accepted in the IFU's own redirect cycle. The FTQ requests the entry
again once s1 has written it. A back-end redirect that names an entry that is
not live is ignored, and a same-cycle IFU redirect is dropped with it.

Results that s2 and s3 send for entries that a redirect has killed land in
dead slots, where nothing reads them. Only the prediction of a dropped
override is blocked. An entry that no stage wrote presents ``head_ftb_hit``
0 and zero meta to the commit unit, and ``head_pred`` is always the current
prediction, including the changes made by redirects. IFU redirects set the
mispredict bit of their offset, like back-end mispredicts.

Commit
~~~~~~

The commit lanes mark offsets committed. Entry ``commit_ptr`` is complete when
it is older than ``ifu_wb_ptr`` and every offset marked valid is committed. The
commit unit takes one complete entry per cycle. An entry left with no valid
offset (flushed before any of its ops was kept) commits without training.

PC read ports
~~~~~~~~~~~~~

Each port registers its index and reads the fetch-target queue in the next
cycle, so the data includes the updates of the cycle in which the index was
given.

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - Next-PC select by priority: restart after a redirect, s3 override, s2
       override, s1 prediction. SRAM read addresses for the FTB and the
       TAGE-SC tables.
   * - s1
     - NLP and uBTB lookup in flops, s1 prediction, FTQ enqueue with the
       snapshot. FTB and TAGE tag match at the end of the stage, bimodal
       counters read from flops.
   * - s2
     - FTB entry decode and the bimodal direction, return target and the
       block's push or pop on the return stack. Override when the
       prediction or the history bits it shifts in differ from s1. TAGE
       provider, alternate and SC sum.
   * - s3
     - Final directions from TAGE-SC, ITTAGE target, return stack for the
       final direction. Final meta. Override when the prediction differs
       from s2.

The BPU predicts one block per cycle. An s2 override costs one cycle and an s3
override two. The BPU stalls s1 while the FTQ has no room, and ``enq_valid``
drops for one cycle when an FTB write buffer is full. A training write that
lands on the block waiting in s1 can change that block's prediction, but never
its start PC or snapshot. ``s2_valid`` and ``s3_valid`` are not gated by a
kill, and the FTQ drops the results that a redirect makes stale.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - Select the block: the redirect target, the IFU's own redirect target,
       or the FTQ request. Send the window address to the memory side.
   * - F1
     - Memory side: tag and data SRAM read, ITLB match for both lines.
   * - F2
     - Memory side: tag compare, way select, parity and PMP check, 34-byte
       window. The response is registered into F3.
   * - F3
     - Predecode of 17 parcels, both boundary chains (with and without a
       skipped first parcel), RVC expansion.
   * - F4
     - Choice of the boundary chain from the spill bit of the block ahead,
       fusion detection and lane placement.
   * - F5
     - Check against the entry's final prediction, FTQ writeback, IFU
       redirect, IBuffer enqueue.

The check stage reads the prediction of the block in F4, or of the block in
F5 while that one waits for its final prediction, and the FTQ answers in the
same cycle. A block's spill bit depends on its final prediction, which is
known only in F5, so the choice of chain for the next block waits until F4.

The memory side answers window requests in order. A request accepted in cycle
t is answered with ``resp_valid`` in cycle t+2 on a hit without stall, from
logic that the IFU registers at the end of that cycle. A miss answers later,
after the fill. A kill drops every request younger than the kill pointer, or
every request with ``kill_all``, that was accepted before the kill cycle. A
request made in the kill cycle is kept. A killed request is never answered,
but a request that leaves F2 in the kill cycle still starts its fills and its
demand walk and updates the cache's replacement and valid bits, like a
prefetch of its lines. The request queue removes killed requests one cycle
after the kill. This keeps the redirect out of the cache state's timing. Requests arrive in FTQ order, because
a kill removes the youngest ones. The memory side's ``req_ready`` depends in
the same cycle on ``resp_ready`` and the kill inputs, so the IFU must not
derive those from ``req_ready``. Each of the two lines of a window
carries its own exception: the ITLB result for the page holding it, then its
PMP result, then an AXI error, in that priority.

Check stage
~~~~~~~~~~~

The check stage compares the predecoded block with the entry's current
prediction and raises an IFU redirect, with the reason, for:

* a predicted-taken offset where no control-flow instruction starts (false
  hit, marked in the hit state),
* a ``jal`` before the block's end that was not predicted taken,
* a direct branch or jump predicted taken to the wrong target,
* a return that was not predicted, to the return stack's top in the
  entry's snapshot,
* a not-taken end that cuts an op or would skip a parcel: the last op of the
  block ends at parcel ``e`` and ``e`` differs from ``fall_through``, other than
  the spill case of ``fall_through`` 16 and ``e`` 17. The entry ends after that
  op, the hit state records a false hit, and the redirect goes to the PC
  after it.

An unpredicted indirect jump ends the block, and the back end resolves it.
Ops after the block's true end are dropped before the IBuffer. When the end
falls between the two instructions of a fusible pair, the first one is
delivered unfused. ``wb_offset`` is the last kept instruction's own offset,
which is the ``jalr``'s when it is the second half of a fused pair.

A block leaves F5, with its ops and its writeback in the same cycle, only once
its prediction is final: ``chk_final`` is high and no override has named the
entry since its prediction was read. Only the first op of a micro-op hit
after a redirect is released one cycle early, and it is held from the
delivery port until its block completes (see the micro-op cache in the IFU
document), so the back end never sees an op whose entry can still change. On the cache path the final
prediction is always there before the block reaches F5, so this costs no
cycle. The FTQ keeps two rules for it: a final prediction changes only with a
redirect that names the entry, and every change that s2 or s3 makes to the
taken flag, taken offset, fall-through or next PC comes with an override
flush.

An override flush (``backend`` clear) only kills younger entries, and its
``refetch`` and ``target`` are ignored. The writeback is not gated by a
back-end flush in the same cycle, because the FTQ drops that writeback
itself.

Reset and initialization
------------------------

Every control flop is reset. Arrays in SRAM are cleared by a walk after reset,
at most 2,048 cycles long. Each unit with such a walk raises its own
``init_done``, and the BPU starts predicting at ``boot_pc`` when all are done.

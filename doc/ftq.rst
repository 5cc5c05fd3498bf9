Fetch target queue
==================

The fetch target queue (FTQ, ``lvf_ftq``) holds up to 64 predicted fetch
blocks between the BPU and the IFU. The BPU writes one block per cycle at
``bpu_ptr``, the IFU fetches them in order from ``ifu_ptr`` and writes its
predecode results back at ``ifu_wb_ptr``, and the commit lanes retire them
at ``commit_ptr``. The FTQ also resolves redirects: it truncates the
redirected entry, moves its pointers, kills the BPU and restarts it with the
entry's history snapshot. The back end reads predictions through four PC
read ports.

Every sub-queue and state queue is indexed by the same pointer value. An
entry is live from the cycle after s1 writes it until the commit unit
consumes it, or until a redirect or an override kills it.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Queue
     - Module
     - Storage
     - Written by
     - Read by
   * - fetch targets (``block_pred_t``)
     - ``lvf_ftq_target_queue``
     - flops
     - s1, s2, s3, redirects
     - fetch request, prefetch request, check read, PC read, restart, head
   * - redirect snapshots (``bpu_snapshot_t``)
     - ``lvf_ftq_array``
     - flops
     - s1
     - restart, head
   * - predecode results (``pd_block_t``)
     - ``lvf_ftq_array``
     - flops
     - writeback
     - back-end restart, head
   * - predictor entries (``ftb_entry_t``) and meta (``bpu_meta_t``)
     - ``lvf_ftq_predictor_queue``
     - two ``lvf_sram_1r1w``
     - s2 and s3 (entries), s3 (meta)
     - head
   * - commit state
     - ``lvf_ftq_commit_state``
     - flops
     - s1, writeback, redirects, commit lanes
     - head
   * - hit, sent, final, resolution
     - ``lvf_ftq_entry_state``
     - flops
     - s1 to s3, requests, writeback, redirects
     - fetch request, check read, head

Pointer arithmetic, arbitration and the next value of every pointer are in
``lvf_ftq_control``, and the redirect datapath, the flush and the registered
restart are in ``lvf_ftq_redirect``.

``lvf_ftq_control`` also keeps the live slots, from ``commit_ptr`` to
``bpu_ptr``, in one flop per entry, so that the back-end redirect pointer is
checked against them without a decode of ``commit_ptr``. The sent slots are
decoded from the pointer flops. ``lvf_ftq_entry_state`` applies a redirect to
the mispredict bits of its entry one cycle late, from flops, and
``head_mispredict`` takes a pending update through a bypass, so the delay is
not seen at the ports.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``ENTRIES``
     - 64
     - Number of entries, a power of two from 4 to 64. With fewer than 64
       entries the FTQ uses the low ``log2(ENTRIES)`` bits of every pointer
       index, drives the upper index bits of its own pointers as zero, and
       toggles the wrap flag when the index passes ``ENTRIES - 1``. The
       formal proofs use 8.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``bpu``
     - ``lvf_bpu_ftq_if.ftq``
     - s1 enqueue, s2 and s3 results, kill and restart.
   * - ``ifu``
     - ``lvf_ftq_ifu_if.ftq``
     - Fetch request, flush, check read and writeback.
   * - ``commit``
     - ``lvf_ftq_commit_if.ftq``
     - The entry at ``commit_ptr`` and its consume handshake.
   * - ``be_redirect``
     - in
     - The back-end redirect, fields as received at the block's port.
   * - ``cm_valid``, ``cm_ptr``, ``cm_offset``
     - in
     - Eight commit lanes in program order.
   * - ``pcr_idx``
     - in
     - Four PC read indices, cycle n.
   * - ``pcr_start_pc``, ``pcr_taken_valid``, ``pcr_taken_offset``,
       ``pcr_next_pc``
     - out
     - The entry's current prediction, cycle n+1.
   * - ``pf_req_valid``, ``pf_req_ready``, ``pf_req_ptr``,
       ``pf_req_start_pc``
     - out, in, out, out
     - Prefetch request at ``pf_ptr``.

Pointers
--------

Each pointer is a ``ftq_ptr_t`` (wrap flag and index), and every pointer
resets to wrap 0, index 0. A pointer ``a`` is older than ``b`` when its
distance from ``commit_ptr`` is smaller. The number of live entries is
``bpu_ptr - commit_ptr``, counted with the wrap flag, from 0 to 64.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Next entry to be
     - Advances on
   * - ``bpu_ptr``
     - written by s1 (``bpu.enq_ptr``)
     - an s1 enqueue
   * - ``pf_ptr``
     - offered to the prefetcher
     - a prefetch handshake, or with ``ifu_ptr``
   * - ``ifu_ptr``
     - sent to fetch (``ifu.req_ptr``)
     - a fetch request handshake, or with ``bpu_ptr`` (see below)
   * - ``ifu_wb_ptr``
     - written back by the check stage
     - an accepted writeback (to ``wb_ptr + 1``)
   * - ``commit_ptr``
     - consumed by the commit unit (``commit.head_ptr``)
     - ``head_consume`` while ``head_valid`` is high

The order ``commit_ptr <= ifu_wb_ptr <= ifu_ptr <= bpu_ptr`` and
``ifu_ptr <= pf_ptr <= bpu_ptr`` holds in every cycle, and so does
``bpu_ptr - commit_ptr <= 64``. A redirect or an override moves pointers
back as described below.

One entry is kept in reserve for the first block after a redirect:

``enq_ready = (live < 63) or (early_sent and live < 64)``

``early_sent`` is set by every back-end or IFU redirect and cleared by the
next enqueue or override. It means that the entry at ``bpu_ptr`` has already
been sent to fetch, by the fetch that the IFU starts in the redirect cycle.
When s1 writes that entry, ``ifu_ptr`` advances with ``bpu_ptr`` and no
request is made for it. The mark is a single flop beside the pointers and not
part of the per-entry sent state, because the slot at ``bpu_ptr`` can still
hold an uncommitted entry when 64 are live.

Normal operation
----------------

Timing is given in cycles relative to the cycle of the event (cycle 0).

.. list-table::
   :header-rows: 1

   * - Event in cycle 0
     - Visible
   * - s1 enqueue (``enq_valid`` and ``enq_ready``)
     - ``enq_ptr`` advances in cycle 1. The entry can be requested in cycle
       1, and ``chk_written`` is high for it from cycle 1.
   * - s2 or s3 write of an entry
     - Fetch targets, check read and PC read data change in cycle 1.
   * - fetch request handshake
     - ``req_ptr`` advances in cycle 1.
   * - writeback
     - ``ifu_wb_ptr`` advances in cycle 1.
   * - commit lane marks the last valid offset of the entry at
       ``commit_ptr``
     - ``head_valid`` in cycle 1 at the earliest.
   * - ``head_consume`` with ``head_valid``
     - ``head_ptr`` advances in cycle 1, and the next entry can be
       presented in cycle 1.
   * - ``pcr_idx``
     - ``pcr_*`` data in cycle 1, including every write of cycle 0.

Enqueue
~~~~~~~

s1 writes the entry at ``bpu_ptr`` with ``enq_pred`` and ``enq_snapshot`` when
``enq_valid`` and ``enq_ready`` are both high and no redirect or override is
taken in the same cycle. The write clears the entry's state: every offset
empty, hit state miss, not sent (or sent, when ``early_sent`` is set), not
final, no mispredict and no resolution. ``enq_ready`` depends on flops only.
The free slot at ``bpu_ptr`` is in fact written in every cycle in which
``enq_ready`` is high, to keep the late ``enq_valid`` off the write enables.
It becomes an entry only with the enqueue, so the writes of other cycles are
never seen.

s2 and s3 results
~~~~~~~~~~~~~~~~~

An ``s2_valid`` or ``s3_valid`` result for a live entry writes the entry's
prediction, and the predictor entry (s2 and s3) and meta (s3). The predictor
entry array has one write port. When s2 and s3 both write in one cycle, s3
is written and the s2 entry is dropped, because s3 writes the same block
again one cycle later. An s3 write sets the entry's final flag. The hit state
follows ``pred.ftb_hit`` of the stage whose entry was written, unless the IFU
has marked a false hit.

Fetch and prefetch requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``req_valid`` is high while ``ifu_ptr`` is older than ``bpu_ptr`` and the
entry at ``ifu_ptr`` has not been sent. ``req_ptr`` is ``ifu_ptr`` and
``req_start_pc`` is the entry's start PC, both from flops, so an entry is
requested one cycle after s1 writes it at the earliest. A request transfers
when ``req_valid`` and ``req_ready`` are high, and it marks the entry sent.

``pf_req_valid`` is high while ``pf_ptr`` is older than ``bpu_ptr``, and
``pf_req_ptr`` and ``pf_req_start_pc`` describe the entry at ``pf_ptr``.
``pf_ptr`` never falls behind ``ifu_ptr``: when ``ifu_ptr`` passes it,
``pf_ptr`` moves with it and the skipped entries are not offered. In the
block, the memory side's prefetcher drives ``pf_req_ready``, and it holds it
low while it is busy or disabled (see the memory side's document, Prefetcher).

Check read
~~~~~~~~~~

The check stage drives ``chk_ptr`` and reads, combinationally from flops:

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``chk_pred``
     - The entry's current prediction.
   * - ``chk_written``
     - ``chk_ptr`` lies in [``commit_ptr``, ``bpu_ptr``), which means that
       s1 has written this allocation of the entry.
   * - ``chk_final``
     - ``chk_written``, and s3 has written the entry or a redirect has
       rewritten it.
   * - ``chk_ras_top``
     - ``ras_top`` of the entry's redirect snapshot.

The IFU must hold the writeback of an entry until ``chk_written`` is high for
it, because a writeback outside the window is dropped.

Writeback
~~~~~~~~~

A writeback (``wb_valid``) is accepted when ``wb_ptr`` lies in
[``commit_ptr``, ``ifu_ptr``), so that the entry is live and has been sent,
and no back-end redirect or override in the same cycle kills it. It stores
``wb_pd``, sets the commit state of every offset in ``wb_op_valid`` to valid
and every other offset to empty, sets the hit state to false hit when
``wb_false_hit`` is high, and moves ``ifu_wb_ptr`` to ``wb_ptr + 1``.
``ifu_wb_ptr`` never moves backward and never passes ``ifu_ptr``. The check
stage writes entries back in order, once per allocation. A writeback with
``wb_redirect`` is also an IFU redirect (see Redirects).

Commit
~~~~~~

Each commit lane with ``cm_valid`` sets the commit state of
(``cm_ptr``, ``cm_offset``) to committed when it is valid. A lane that names
an empty or committed offset has no effect. Lanes may name any entries, in
program order, and only the index bits of ``cm_ptr`` are used. The entry at
``commit_ptr`` is complete when it is older than ``ifu_wb_ptr`` and none of
its offsets is still valid. The FTQ then raises ``head_valid`` with these
fields of the entry:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``head_ptr``
     - ``commit_ptr``
   * - ``head_has_ops``
     - At least one offset is committed. The commit unit does not train on
       an entry without one.
   * - ``head_pred``
     - The current prediction, including redirect updates.
   * - ``head_ftb_hit``, ``head_ftb_entry``
     - The FTB entry as predicted at s2 or s3, and whether it hit (hit or
       false hit). ``head_ftb_hit`` is 0 when no stage wrote the entry.
   * - ``head_meta``
     - The s3 meta, or zero when s3 never wrote the entry.
   * - ``head_snapshot``, ``head_pd``
     - The redirect snapshot and the predecode results.
   * - ``head_false_hit``
     - The hit state is false hit.
   * - ``head_mispredict``
     - One bit per offset, set at the resolved offset of each mispredict
       or IFU redirect that the entry kept.
   * - ``head_resolved``, ``head_resolved_taken``,
       ``head_resolved_offset``, ``head_resolved_target``
     - The resolution of the last redirect on the entry.

The predictor entry and meta arrays are SRAMs with one cycle of read latency.
The FTQ reads the next head every cycle, so the commit unit can consume one
entry per cycle. When one of them is written at the slot being read,
``head_valid`` waits one more cycle for the new data. ``commit_ptr``
advances on ``head_consume``, and a consume without ``head_valid`` is
ignored.

PC read ports
~~~~~~~~~~~~~

Each port registers ``pcr_idx`` and reads the fetch targets in the next
cycle, so the data in cycle n+1 includes every write of cycle n.
``pcr_taken_valid`` and ``pcr_taken_offset`` are the prediction's ``taken``
and ``taken_offset``, and after a redirect they are the resolved ones. The
data for an entry that is not live is undefined.

Overrides
---------

An ``s3_override`` or ``s2_override`` for live entry ``k`` writes the entry's
new prediction, sets ``bpu_ptr`` to ``k + 1``, pulls ``ifu_ptr`` and
``pf_ptr`` back to ``k + 1`` when they are further on (``ifu_wb_ptr`` too,
which only a late s3 can find there), and sends a flush
with ``valid`` 1, ``backend`` 0, ``refetch`` 0, ``ptr`` ``k`` and ``target``
the new next PC. The flush kills the fetch of every entry younger than ``k``.
The fetch of ``k`` itself goes on, and no request is repeated for it. An s1
enqueue in the override cycle is dropped, and an s3 override also drops the
s2 result of that cycle.
While ``valid`` is low outside reset, the other fields of the flush are
undefined, because the override entry and target are selected before the
override is known to win.

Redirects
---------

A back-end redirect at (``i``, ``o``) and an IFU redirect for entry ``j`` at
``wb_offset`` are handled alike. In cycle 0 the FTQ:

* raises ``bpu.kill``,
* sends a flush for a back-end redirect only (see below),
* maps a mispredict on a fused jump (``pd.fused_jump[o]`` set, ``o`` at most
  13) to offset ``o + 2``, the resolved offset,
* truncates the entry and updates its prediction, state and resolution,
* sets ``bpu_ptr``, ``pf_ptr``, ``ifu_ptr`` and ``ifu_wb_ptr`` to the entry
  after the redirected one, and sets ``early_sent``.

.. list-table::
   :header-rows: 1

   * - Redirect
     - Offsets kept
     - ``taken``, ``taken_offset``
     - ``fall_through``
     - ``next_pc``
     - Mispredict bit
   * - back-end mispredict
     - up to and including the resolved offset
     - ``taken``, resolved offset
     - resolved offset plus the op's length in parcels
     - ``target``
     - set
   * - back-end flush
     - before ``o``
     - 0, ``o``
     - ``o``
     - ``target``
     - none
   * - IFU redirect
     - up to and including the resolved offset
     - ``wb_taken``, resolved offset
     - resolved offset plus the op's length in parcels
     - ``wb_target``
     - set

``taken_is_rvc`` becomes the RVC flag of the predecode results at the
resolved offset. Offsets that are not kept go to empty, and their mispredict
bits are cleared. Offsets kept keep their state, except that an IFU redirect
applies the mask to the commit state it writes back. The start PC, FTB hit
and slot fields of the prediction do not change. The entry's final flag is set and its
resolution records the taken flag, the resolved offset (``o`` for a flush)
and the 64-bit target cut to 50 bits.

The back-end flush in cycle 0 carries ``valid`` 1, ``backend`` 1, ``ptr``
``i``, ``refetch`` 1 and ``target`` = ``target[49:0]``. ``target_fault`` is set
when the 64-bit target is not canonical for the new context:

.. list-table::
   :header-rows: 1

   * - Context
     - Canonical when
     - ``target_cause``
   * - machine mode, or any mode with ``satp`` bare
     - bits 63:48 are zero
     - 1 (instruction access fault)
   * - S or U mode, Sv39
     - bits 63:38 are equal
     - 12 (instruction page fault)
   * - S or U mode, Sv48
     - bits 63:47 are equal
     - 12 (instruction page fault)

An IFU redirect sends no flush, because the IFU kills its own younger stages
and starts the target fetch itself. Both kinds restart the BPU in cycle 1
from registers:

.. list-table::
   :header-rows: 1

   * - ``restart`` field
     - Value
   * - ``valid``, ``backend``
     - 1, and 1 for a back-end redirect
   * - ``ptr``, ``target``
     - the redirected entry and the target
   * - ``snapshot``
     - the entry's redirect snapshot
   * - ``pred``
     - the entry's updated prediction
   * - ``cfi_offset``
     - the resolved offset (``o`` for a flush)
   * - ``cfi_valid``
     - a mispredict or IFU redirect whose op at the resolved offset is a
       control-flow instruction in the predecode results
   * - ``cfi_taken``
     - the updated prediction's ``taken``
   * - ``cfi_kind``, ``cfi_is_call``, ``cfi_is_ret``, ``cfi_is_rvc``
     - the predecode results at the resolved offset
   * - ``cfi_pc``
     - ``start_pc + 2 * cfi_offset``

A back-end redirect reads the predecode results from the FTQ. An IFU
redirect uses ``wb_pd`` of the same writeback. In cycle 1 after a back-end
redirect, data of the PC read ports already shows the update.

Priority in one cycle
---------------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - back-end redirect at ``i`` and a writeback for ``j``
     - ``j`` older than ``i``: the writeback is accepted as data and its
       redirect is dropped. Otherwise the writeback is dropped entirely.
   * - override of ``k`` and a writeback for ``j``
     - ``j`` younger than ``k``: the writeback is dropped. Otherwise it is
       accepted, and a redirect with it wins over the override.
   * - back-end or IFU redirect and s2 or s3 results
     - Results for entries younger than the redirected one are dropped.
       Overrides are dropped, and so is the prediction of an override. A
       result for the redirected entry writes only its predictor entry and
       meta. A plain result for an older entry is written.
   * - s3 override and s2 result
     - The s2 result is dropped.
   * - redirect or override and an s1 enqueue
     - The enqueue is dropped.
   * - redirect or override and a fetch or prefetch handshake
     - The pointers move to the redirect's or override's value. A request
       for an entry younger than the redirected or overridden one is void,
       and the IFU must drop it. The entry is requested again after s1
       writes it again.
   * - redirect and commit lanes or ``head_consume``
     - All take effect. Truncation wins on an offset that a lane also names.

A back-end redirect whose pointer is not live is ignored, and the checker
flags it. An IFU redirect in the same cycle is dropped with it. A redirect
may follow another in the next cycle.

Full queue
----------

When all 64 entries are live at a redirect (the first block after an earlier
redirect took the reserve, and the youngest entry is redirected), the slot of
the next entry still holds the oldest uncommitted entry. ``enq_ready`` stays
low until the commit unit consumes it, so s1 waits, ``chk_written`` stays low
for the early fetch, and the IFU holds that fetch at F5. The enqueue then
proceeds in the cycle after the consume.

Reset
-----

Every pointer, ``early_sent``, the commit state, hit, sent, final, written and
resolution flags, ``restart.valid`` and the PC read index registers are
reset. The arrays of fetch targets, snapshots, predecode results, predictor
entries and meta are not, and nothing reads them before they are written.
While ``rst_n`` is low, ``enq_ready``, ``req_valid``, ``pf_req_valid``,
``head_valid``, ``chk_written``, ``kill`` and the flush are low. The first
entry after reset is written by the BPU at ``boot_pc``.

Assertions
----------

``lvf_ftq_checker`` is bound to every instance of ``lvf_ftq`` by
``lvf_ftq_bind``. Its properties are:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - pointer order
     - The order above and at most ``ENTRIES`` live, every cycle.
   * - no overwrite
     - s1 writes only a slot that holds no live entry.
   * - send once
     - A request or an early send names an entry that has not been sent
       in its allocation, and every accepted writeback names a sent entry.
   * - commit once
     - Each allocation is consumed once, only with ``head_valid``, and only
       after it has been written back.
   * - writeback window
     - An accepted writeback lies in [``commit_ptr``, ``bpu_ptr``).
   * - redirect effects
     - At most one redirect or override takes effect per cycle, ``kill`` is
       followed by exactly one restart for the same entry, and the pointers
       after it equal the entry after the redirected one.
   * - handshakes
     - ``head_consume`` only with ``head_valid``, a back-end redirect only
       for an entry in [``commit_ptr``, ``ifu_wb_ptr``), s2 and s3 results
       only for live entries, and a waiting fetch request is held unless a
       flush or a redirect withdraws it.
   * - allocations
     - A pointer moves back only on a redirect or an override,
       ``commit_ptr`` moves by one on each consume, s1 writes no slot that
       holds an allocation, and the allocations held are exactly the slots
       in [``commit_ptr``, ``bpu_ptr``).
   * - writeback order
     - The check stage writes entries back in order, once per allocation.
   * - live slots
     - The live-slot flops of ``lvf_ftq_control`` equal [``commit_ptr``,
       ``bpu_ptr``) (``lvf_ftq_control_checker``, bound to
       ``lvf_ftq_control``).
   * - reset
     - No transfer is offered while ``rst_n`` is low.

Every property is also written as a single-expression assertion under the
``LVF_FORMAL`` define, for the proofs at eight entries. There the handshake
rules and the rule that every accepted writeback names a sent entry are
assumptions on the neighbours, and the rest are assertions.

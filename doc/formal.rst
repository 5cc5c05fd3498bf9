Formal proofs
=============

Five proofs run with SymbiYosys. Each reads one unit through the
``read_slang`` front end of Yosys, together with its bound checker compiled
with the ``LVF_FORMAL`` define, under a harness in ``dv/formal`` that drives
every input of the unit from free values. The assumptions listed with each
proof are the only limits on those values. Reset is asserted in the first
cycle and is free after it, so every proof also covers reset in the middle of
traffic.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine and depth
   * - ``ftq``
     - ``lvf_ftq`` at 8 entries
     - ``abc pdr``, unbounded
   * - ``ftq_progress``
     - ``lvf_ftq`` at 8 entries
     - ``abc pdr``, unbounded
   * - ``ibuf``
     - ``lvf_ibuf`` at its full size (48 entries)
     - ``smtbmc yices``, bounded at 7 cycles from reset
   * - ``mshr``
     - ``lvf_icache_mshr`` and ``lvf_axi_read`` at their full size (4
       MSHRs)
     - ``abc pdr``, unbounded
   * - ``rq``
     - ``lvf_fetch_rq`` at its full size (4 requests)
     - ``smtbmc yices``, k-induction with k = 6, unbounded

An unbounded proof holds for every state reachable from reset, with no depth
limit. The bounded proof of the instruction buffer holds for every trace of 7
cycles from reset (reset in cycle 0, traffic in cycles 1 to 6), which lets
the buffer fill, but not every trace in which the read pointer goes round
the end. Each proof also has a cover job, which shows that the proof is not
vacuous by reaching a list of cover points within a stated number of cycles.

Every property is a clocked assertion of one expression under
``LVF_FORMAL``. The checker writes the same rule as a concurrent assertion,
named in the tables below, which the simulator runs. The checkers are bound
in every top-level test through ``rtl/chk/*.f``. The checkers of the FTQ
pointer proof also run in every ``ftq_*`` and ``ftq8_*`` test, and the MSHR
and request-queue checkers in every ``mem_*`` test. Each assumption about a
neighbouring unit is asserted in simulation, so the testbenches and the
neighbouring units are held to the same rules.

FTQ pointers and commit
-----------------------

The harness ``lvf_ftq_formal`` sets ``ENTRIES`` to 8. The properties are in
``rtl/chk/lvf_ftq_checker.sv`` and ``rtl/chk/lvf_ftq_control_checker.sv``.

Age is the distance of a pointer from ``commit_ptr``, counted with the wrap
flag. The checker keeps its own record of which slots hold an allocation
(``held``). A slot is marked at an s1 enqueue, and cleared when the commit
unit consumes it or when a redirect or an override kills it.

.. list-table::
   :header-rows: 1

   * - Group
     - Rule
     - Concurrent assertion
   * - pointer order
     - ``commit_ptr <= ifu_wb_ptr <= ifu_ptr <= pf_ptr <= bpu_ptr`` by age,
       and at most ``ENTRIES`` live.
     - ``pointer_order``
   * -
     - A pointer moves back only on a redirect or an override.
     - ``forward_only``
   * - no reuse before commit
     - s1 writes a slot only while the live count is below ``ENTRIES``.
     - ``no_overwrite``
   * -
     - s1 never writes a slot that holds an allocation.
     - ``alloc_free``
   * -
     - The held slots are exactly the slots in [``commit_ptr``,
       ``bpu_ptr``).
     - ``held_live``
   * -
     - The live-slot flops of ``lvf_ftq_control`` equal [``commit_ptr``,
       ``bpu_ptr``). This is asserted by ``lvf_ftq_control_checker``,
       which is bound to ``lvf_ftq_control``.
     - ``live_slots_match``
   * - exactly-once commit
     - A consume names a held slot, not yet consumed in this allocation, at
       ``head_ptr`` and older than ``ifu_wb_ptr``.
     - ``commit_once``, ``consume_held``
   * -
     - ``commit_ptr`` moves by one on each consume and at no other time.
     - ``commit_step``
   * - send and writeback
     - A request names an unsent entry at ``ifu_ptr`` that is live, and an
       accepted writeback lies in [``commit_ptr``, ``bpu_ptr``).
     - ``send_once``, ``writeback_window``
   * -
     - A waiting fetch request is held unless a flush or a redirect takes it
       back.
     - ``request_held``
   * - redirects
     - At most one redirect or override takes effect in a cycle.
     - ``one_redirect``
   * -
     - ``kill`` equals a redirect, drops the enqueue and the override of that
       cycle, and is followed by one restart for the same entry.
     - ``kill_on_redirect``, ``redirect_drops_enqueue``,
       ``restart_after_kill``, ``restart_only_after_kill``
   * -
     - After a redirect every pointer but ``commit_ptr`` is the entry after
       the redirected one, and ``early_sent`` is set.
     - ``redirect_pointers``
   * -
     - The flush comes from a back-end redirect or an override and carries
       its fields.
     - ``flush_source``, ``flush_backend_fields``,
       ``flush_override_fields``
   * - handshakes and reset
     - An enqueue needs ``enq_valid`` and ``enq_ready``, and no transfer is
       offered while ``rst_n`` is low.
     - ``enq_only_when_ready``, ``quiet_in_reset``

Together, ``held_live``, ``consume_held`` and ``commit_step`` show that
nothing is lost or duplicated. An allocation leaves the record only when it
is consumed at ``commit_ptr`` or killed, ``commit_ptr`` skips none, and a
second consume of the same allocation finds its slot cleared.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
     - Checked in simulation by
   * - ``head_consume`` only with ``head_valid``.
     - The commit unit consumes only a presented head.
     - ``consume_with_head``
   * - An accepted writeback names an entry that was sent.
     - The check stage writes back only what it fetched.
     - ``writeback_after_send``
   * - An accepted writeback names an entry not yet written back in its
       allocation, and every older live entry has been written back.
     - The check stage writes entries back in order, once per allocation.
     - ``writeback_order``
   * - A back-end redirect names an entry in [``commit_ptr``,
       ``ifu_wb_ptr``).
     - The back end redirects only ops that were delivered and are not yet
       committed.
     - ``backend_redirect_window``
   * - s2 and s3 results name live entries.
     - ``kill`` empties the BPU stages, so they hold only live entries.
     - ``s2_result_live``, ``s3_result_live``

Note that the writeback-order assumption is needed. Without it the proof
finds traces in which ``ifu_wb_ptr`` moves back, for example when the IFU
writes back the oldest entry a second time while all eight entries are
written back. The two pointers are then a full queue apart, and the FTQ does
not see ``ifu_wb_ptr`` as younger than ``wb_ptr``.

FTQ progress
------------

The progress proof uses the same harness and assumptions at 8 entries, with
``rtl/chk/lvf_ftq_progress_checker.sv``. It also takes the 19 assertions of
the pointer proof as assumptions, which is sound because ``ftq_prove`` proves
them under the same assumptions.

.. list-table::
   :header-rows: 1

   * - Rule
     - Bound
     - Concurrent assertion
   * - While an entry waits at ``ifu_ptr`` (its age is below that of
       ``bpu_ptr``), ``req_ready`` is high and no redirect or override takes
       effect, the FTQ sends it.
     - The same cycle (``SEND_BOUND`` = 0).
     - ``send_within_bound``
   * - After a back-end redirect, or an IFU redirect of a sent entry while no
       back-end redirect is offered, ``restart.valid`` is high with the
       redirected pointer.
     - The next cycle.
     - ``restart_next_cycle``

Instruction buffer
------------------

``lvf_ibuf`` has no size parameter, so it is proved at its full size: 48
entries, 16 lanes in and 8 lanes out. The harness ``lvf_ibuf_formal`` drives
every field of every op with 0 except the seven low bits of ``raw``. The
checker ``rtl/chk/lvf_ibuf_flow_checker.sv`` assumes that these bits carry a
sequence number: lane i of the enqueue port holds the number of ops pushed
since the last flush or reset, plus i, modulo 128. The buffer holds at most
56 ops, so every op held has its own number, and a lost, copied or swapped
op shows as a wrong number. The buffer moves ops without reading their
contents, apart from ``pc_from_redirect``, which selects ``dlv_pc``, so the
result holds for any contents.

An op is pushed when ``enq_valid``, ``enq_ready`` and its mask bit are high
and no back-end flush is taken in that cycle. It is delivered when its lane
of ``dlv_valid`` is high together with ``dlv_ready``. A back-end flush drops
every op held.

.. list-table::
   :header-rows: 1

   * - Rule (proof)
     - Rule (simulation)
     - Concurrent assertion
   * - Delivered lane j carries the number of ops delivered since the last
       flush, plus j.
     - Each delivered op equals the next op pushed since the last flush and
       not yet delivered. The checker keeps the pushed ops in a 64-entry
       shadow queue.
     - ``delivered_in_order``
   * - ``empty`` is high only when every op pushed has been delivered.
     - ``empty`` is high only when the shadow queue is empty, which holds at
       most 56 ops.
     - ``empty_when_drained``, ``shadow_room``

The one assumption on the IFU is that the enqueue mask runs from lane 0
(``mask_from_lane_zero``). The numbering rule is an assumption of the proof
only.

MSHRs
-----

The proof reads ``lvf_icache_mshr`` and ``lvf_axi_read`` at their full size.
The harness ``lvf_mshr_formal`` drives the demand misses, the prefetch miss,
``fence_i`` and the AXI inputs from free values. Line 0 of a window takes its
tag from 2 values and its set from 0 to 3, line 1 lies in the next set, and
the prefetch line takes its tag from 2 values and its set from 0 to 7. The
checker ``rtl/chk/lvf_mshr_checker.sv`` is bound to ``lvf_icache_mshr`` and
counts the reads accepted on AR and their beats per ID.

An MSHR is live from its allocation until it returns to idle, unless a
``fence.i`` has dropped it. A dropped MSHR still takes its beats but owns no
line.

.. list-table::
   :header-rows: 1

   * - Rule
     - Concurrent assertion
   * - No two live MSHRs hold the same line.
     - ``one_mshr_per_line``
   * - Each allocation takes an idle MSHR, and no MSHR is taken twice in a
       cycle.
     - ``alloc_idle_only``
   * - An AR is accepted only for an MSHR waiting to send, and only when its
       ID has no read outstanding.
     - ``read_per_owner``
   * - Every beat of a read goes to the MSHR of its ID, which is waiting for
       data.
     - ``beat_to_owner``
   * - The IDs with a read outstanding are exactly the MSHRs waiting for
       data.
     - ``busy_matches_owner``
   * - An MSHR is done in the cycle of its last beat or the next one
       (``FILL_BOUND`` = 1).
     - ``fill_within_bound``

.. list-table::
   :header-rows: 1

   * - Assumption
     - Checked in simulation by
   * - The L2 sends beats only for a read it was sent, or for a read that
       was in flight at reset until its ID is used again. The interface
       specification says such late beats are accepted and dropped.
     - ``beat_for_read_sent``
   * - A line 1 miss comes only with a line 0 miss, a miss only while its
       line is looked up at F2, and the two lines differ.
     - ``window_lines``

Request queue
-------------

The proof reads ``lvf_fetch_rq`` at its full size. The harness
``lvf_rq_formal`` pushes a request in the cycle after an accept, and accepts
only while ``space`` is high and no replay is offered, as ``lvf_fetch_mem``
does. The pointers, the F2 outcome (``f2_park`` included), the kills, the MSHR
and walker inputs, ``push_lookup``, ``uop_enable`` and the micro-op reports
are free. The checker ``rtl/chk/lvf_rq_kill_checker.sv`` keeps its own record
of the held requests (pushed, and neither answered, dropped nor killed), their
pointers and the oldest slot. A kill in cycle t removes from the record every
held request that its pointer or ``kill_all`` covers and that is not
answered in cycle t, and a push in cycle t that the kill covers is not
recorded.

The record also holds the micro-op verdict of each request, as the Memory
side guide describes it (Lookup verdict). A request pushed with
``push_lookup`` and ``uop_enable`` is undecided until a report names it or a
cycle has ``uop_enable`` low, and it is served after a hit report. It waits
from an F2 wait until its replay is taken, and it is parked when F2 sent it
to wait with ``f2_park``. A served request that waits at the oldest slot is
dropped from the record in that cycle.

.. list-table::
   :header-rows: 1

   * - Rule
     - Concurrent assertion
   * - The live requests of the queue (valid and not dead) are exactly the
       held ones, so a kill marks its requests dead in the next cycle and no
       request is lost.
     - ``live_matches_held``
   * - A request marked dead is removed in the next cycle.
     - ``dead_removed``
   * - ``head`` is the oldest held request, the held requests follow it in
       order, and the dead ones follow them.
     - ``queue_order``
   * - A push lands on the slot after the last held request, in a queue
       that holds fewer than four.
     - ``push_behind_live``
   * - A replay is offered only for a held request that this cycle's kill
       does not cover.
     - ``replay_not_killed``
   * - The count equals the held and dead requests.
     - ``count_matches``
   * - A held request keeps its pointer, and the held pointers run in FTQ
       order from the oldest.
     - ``pointer_kept``, ``held_in_ftq_order``
   * - The pending, served, waiting and parked flags of every held request
       equal the record.
     - ``verdict_flags_match``
   * - A served request is never offered for replay, so the queue never sends
       it back to start a miss or a walk.
     - ``served_not_replayed``
   * - A parked request is offered for replay only after its verdict.
     - ``parked_replay_after_decision``
   * - A served request that waits at the head leaves the queue, and
       ``head`` moves past it in the next cycle.
     - ``served_head_dropped``

.. list-table::
   :header-rows: 1

   * - Assumption
     - Checked in simulation by
   * - F2 answers only the oldest held request, and never one that waits in
       the queue.
     - ``answer_oldest``
   * - F2 sends to wait only a held request that does not wait already, and
       not in a cycle it answers.
     - ``wait_held``
   * - A push follows a cycle in which ``space`` was high.
     - ``push_after_space``
   * - A pushed pointer is younger than every held request.
     - ``push_in_ftq_order``
   * - A pointer kill lies within one FTQ length of the held and pushed
       requests.
     - ``kill_within_ftq``
   * - A replay is taken only when one is offered.
     - ``replay_taken_when_offered``

The micro-op reports are not limited, so the rules hold for reports that
name any pointer at any time. F2 itself is outside the proof, so its side of
the rule on served requests is asserted in simulation only:
``served_parked_start_nothing`` fires when F2 issues a walk, or sends a
request to wait on an MSHR or for a retry, while the request is parked or
served. The ``mem_*`` testbenches send no micro-op reports, so the verdict
rules run with reports only in the top-level tests.

What is not proved
------------------

* Sizes other than eight FTQ entries, the 64-entry default included.
* FTQ progress beyond the send and the restart. No bound is proved from
  enqueue to writeback or from writeback to consume, and the BPU is not in
  the proof, so the time from the restart to the next enqueue is not bounded.
* FTQ completion by op. The rule that ``head_valid`` waits until every
  written-back op of the entry has been committed by a commit lane is neither
  proved nor asserted by the checker, whose binding carries no commit-lane
  ports.
* FTQ data. Predictions, snapshots, predecode results, predictor entries,
  meta, the redirect datapath, the restart fields other than ``ptr``, the
  flush target and the PC read data are not checked.
* The instruction buffer beyond 7 cycles from reset, so the read pointer
  going round the end after a full buffer is checked only in simulation.
  Neither k-induction nor ``abc pdr`` decided an unbounded proof in runs of
  8 to 18 minutes, and the bounded proof grows quickly with depth (its
  seventh cycle alone takes about 90 s).
* Instruction buffer data other than the sequence numbers, and ``dlv_pc``.
  The argument from numbers rests on the buffer not reading op contents,
  which was seen by reading ``lvf_ibuf`` and is not checked by a tool.
  ``dlv_hold`` is free in the proof, and no bound is proved on the delivery
  of a held op.
* MSHR lines other than the drawn tags and sets, the grant fields
  (``wait_id``, ``done_error``, ``full``), the fill data, the merge of a miss
  into a live MSHR, the prefetch reserve, and the time the L2 takes to send
  the beats. The cache arrays, F2 and the prefetcher are outside the proof.
* Request-queue replay order, line waits, retries, recorded faults and the
  walk owner. F1 and F2 of ``lvf_fetch_mem`` are replaced by the assumptions
  above, so the response suppression in the kill cycle, the F1 and F2 valid
  flags and the parking of an undecided request at F2 are not proved.
* Note that the queue keeps the walk owner when it drops a served head, so a
  walker fault of that walk would be recorded for the next request pushed
  into the slot. This is safe only while a served request never owns a walk,
  which rests on F2 parking every undecided request and on the micro-op cache
  reporting only marked requests and never a hit after a miss for the same
  block. Neither is proved.
* Behaviour outside the assumptions, such as a back-end redirect for an FTQ
  entry that is not live, which the FTQ specification says is ignored.

Running the proofs
------------------

Run ``make formal`` for every job, or ``make formal-NAME`` for one proof and
its cover job. It requires ``sby`` and ``yosys`` with ``read_slang``, the
``abc`` that comes with Yosys, and ``yices-smt2``. Each job writes
``BUILD/formal/NAME_TASK/result`` in the form the other checks use, with the
SymbiYosys log in ``check.log`` and its work folder in ``work``.

.. list-table::
   :header-rows: 1

   * - Job
     - Passes when
   * - ``ftq_prove``
     - Every one of the 19 assertions is proved.
   * - ``ftq_cover``
     - Every one of the 9 cover points in ``lvf_ftq_cover`` is reached
       within 30 cycles.
   * - ``ftq_progress_prove``
     - Both progress assertions are proved.
   * - ``ftq_progress_cover``
     - Back-to-back sends and a restart after each kind of redirect are
       reached within 16 cycles.
   * - ``ibuf_prove``
     - Both assertions hold in every trace of 7 cycles from reset.
   * - ``ibuf_cover``
     - A full buffer with a full delivery register, a push of 16 ops in a
       cycle that delivers 8, a flush of a busy buffer and a delivery after
       the read pointer has gone round the end are reached within 24
       cycles.
   * - ``mshr_prove``
     - Every one of the 6 assertions is proved.
   * - ``mshr_cover``
     - All four MSHRs in use, a fill beside a beat for another MSHR, a beat
       for a dropped MSHR and a prefetch beside a demand allocation are
       reached within 20 cycles.
   * - ``rq_prove``
     - Every one of the 12 assertions is proved.
   * - ``rq_cover``
     - A pointer kill of part of a full queue, a push killed and a push kept
       in a kill cycle, a push over a dead slot, a replay after a kill, a
       served head dropped beside a push, and a decided parked request
       replayed ahead of the head are reached within 20 cycles.

A job fails on a counterexample, an undecided or timed-out proof, an
unreached cover point, or a tool error. It also fails when the number of
assertions, assumptions or cover points that Yosys reads differs from the
counts in its ``.sby`` file, so that a lost define or binding cannot pass an
empty proof and an added assumption cannot pass unnoticed. When you add a
property, update the count in the same change. SymbiYosys stops a job after
1,800 s, and ``FORMAL_TIMEOUT`` (2,100 s) bounds the whole job.

The cover points of the new proofs sit in their checkers under
``LVF_FORMAL_COVER``, which only the cover jobs define. Those of the FTQ
pointer proof are in ``lvf_ftq_cover`` and those of the MSHR proof in
``lvf_mshr_cover``, both in ``dv/formal``.

Run time
--------

Each job runs on one core. One run of ``make -j3 formal`` on an eight-core
machine shared with other work (load average about 55) took 16 min 23 s of
wall time. The table gives the wall time of each job from its log in that
run, and the processor time that SymbiYosys reports.

.. list-table::
   :header-rows: 1

   * - Job
     - Wall time
     - Processor time
   * - ``ftq_prove``
     - 14 min 6 s
     - 308 s
   * - ``ftq_cover``
     - 15 min 3 s
     - 348 s
   * - ``ftq_progress_prove``
     - 10 min 58 s
     - 227 s
   * - ``ftq_progress_cover``
     - 24 s
     - 13 s
   * - ``ibuf_prove``
     - 4 min 25 s
     - 135 s
   * - ``ibuf_cover``
     - 2 min 15 s
     - 93 s
   * - ``mshr_prove``
     - 29 s
     - 19 s
   * - ``mshr_cover``
     - 2 s
     - 2 s
   * - ``rq_prove``
     - 16 s
     - 12 s
   * - ``rq_cover``
     - 3 s
     - 3 s

The time of ``ftq_prove`` and ``ftq_progress_prove`` changes with the FTQ's
control logic, and that of ``ibuf_prove`` grows quickly with its depth, so
measure them again after a change to ``lvf_ftq_control`` or ``lvf_ibuf``.

Formal proofs
=============

The fetch target queue is proved with SymbiYosys at eight entries. Yosys reads
``lvf_ftq`` with ``ENTRIES`` set to 8 through its built-in ``read_slang``,
together with the bound checker ``lvf_ftq_checker`` compiled with the
``LVF_FORMAL`` define. The harness ``lvf_ftq_formal`` in ``dv/formal`` drives
every input of the FTQ from free values, so the BPU, the IFU, the back end and
the commit lanes can do anything in any cycle that the assumptions below
allow. Reset is asserted in the first cycle and is free after it, so the
proof also covers reset in the middle of traffic.

The proof is unbounded. ``abc pdr`` proves every assertion for every state
reachable from reset, with no depth limit. A second job checks that the
proof is not vacuous: it reaches a list of cover points within 30 cycles.

Properties
----------

Every property is a clocked assertion of one expression under ``LVF_FORMAL``
in ``rtl/chk/lvf_ftq_checker.sv`` or ``rtl/chk/lvf_ftq_control_checker.sv``. The same rule is written there as a
concurrent assertion, which the simulator runs in every ``ftq_*`` and
``ftq8_*`` test.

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

Assumptions
-----------

The proof assumes only what the FTQ specification and the interface
specification require of the neighbours. The checker asserts each of them in
simulation, so the testbenches are held to the same rules.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
     - Checked in simulation by
   * - Reset is low in the first cycle.
     - The pointers and state flops have no other defined value.
     - None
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

What is not proved
------------------

* Sizes other than eight entries, the 64-entry default included.
* Progress. No bound is proved on the time from enqueue to fetch request or
  from writeback to consume, so a queue that stops moving passes the proof.
* Completion by op. The rule that ``head_valid`` waits until every
  written-back op of the entry has been committed by a commit lane is neither
  proved nor asserted by the checker, whose binding carries no commit-lane
  ports.
* Data. Predictions, snapshots, predecode results, predictor entries, meta,
  the redirect datapath, the restart fields other than ``ptr``, the flush
  target and the PC read data are not checked by the proof.
* Behaviour outside the assumptions, such as a back-end redirect for an
  entry that is not live, which the FTQ specification says is ignored.

Running the proofs
------------------

Run ``make formal``. It requires ``sby`` and ``yosys`` with ``read_slang``,
the ``abc`` that comes with Yosys, and ``yices-smt2``. Each job writes
``BUILD/formal/ftq_JOB/result`` in the form the other checks use, with the
SymbiYosys log in ``check.log`` and its work folder in ``work``.

.. list-table::
   :header-rows: 1

   * - Job
     - Engine
     - Passes when
   * - ``ftq_prove``
     - ``abc pdr``, unbounded
     - Every one of the 19 assertions is proved.
   * - ``ftq_cover``
     - ``smtbmc yices``, 30 cycles
     - Every one of the 9 cover points in ``lvf_ftq_cover`` is reached.

A job fails on a counterexample, an undecided or timed-out proof, an
unreached cover point, or a tool error. It also fails when the number of
assertions, assumptions or cover points that Yosys reads differs from the
counts in ``dv/formal/ftq.sby``, so that a lost define or binding cannot pass
an empty proof and an added assumption cannot pass unnoticed. When you add a
property, update the count in the same change. SymbiYosys stops a job after
1,800 s, and ``FORMAL_TIMEOUT`` (2,100 s) bounds the whole job.

The cover points are a full queue, a full queue after ``commit_ptr`` has
wrapped, a redirect with a full queue, the reserve entry taken by an early
send, an override that pulls ``ifu_ptr`` back, a back-end redirect and an IFU
redirect in the same cycle as a consume, a writeback with a full queue, and
nine consumes in one trace.

Run time
--------

Each job runs on one core, so ``make -j2 formal`` runs both at once. In
three runs of ``make -j2 formal`` on an eight-core machine shared with other
work, the wall time was 4.5 to 11 min. ``ftq_prove`` took 268 s to 660 s and
``ftq_cover`` 216 s to 336 s. The time of ``ftq_prove`` also changes with the
FTQ's control logic, so measure it again after a change to
``lvf_ftq_control``.

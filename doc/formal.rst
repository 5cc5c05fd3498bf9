Formal proofs
=============

Five SymbiYosys proofs read one unit each through Yosys's ``read_slang``,
with its checker compiled under ``LVF_FORMAL``, in a harness in
``dv/formal`` whose inputs are free but for the assumptions below. Reset is
free after the first cycle. Every property and every assumption about a
neighbour is also a concurrent assertion in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine and depth
     - Properties
     - Assumptions
   * - ``ftq``
     - ``lvf_ftq``, 8 entries
     - ``abc pdr``, unbounded
     - 21: pointer order, no slot reuse before commit, held slots exactly
       [``commit_ptr``, ``bpu_ptr``), exactly-once commit, one send per
       entry, writeback in the live window, one redirect a cycle, one restart
       per kill, flush fields, handshakes, fetch and prefetch request
       registers equal to the queue at their pointers
     - 5: a consume only with ``head_valid``, writebacks only of sent
       entries, in order and once per allocation, back-end redirects in
       [``commit_ptr``, ``ifu_wb_ptr``) or at ``ifu_wb_ptr`` with its
       writeback, s2 and s3 results for live entries
   * - ``ftq_progress``
     - ``lvf_ftq``, 8 entries
     - ``abc pdr``, unbounded
     - 2: an entry waiting at ``ifu_ptr`` is sent in the same cycle while
       ``req_ready`` is high and no redirect takes effect, and
       ``restart.valid`` is high in the next cycle exactly after a back-end
       redirect or an IFU redirect of a sent entry that no override of an
       older entry drops
     - the 5 above and the 21 properties of ``ftq``
   * - ``ibuf``
     - ``lvf_ibuf``, 48 entries, 16 in, 8 out
     - ``smtbmc yices``, bounded at 7 cycles from reset
     - 2: delivered lane j carries the number of ops delivered since the last
       flush plus j, and ``empty`` only when every pushed op is delivered
     - 2: the enqueue mask runs from lane 0, and (proof only) lane i carries
       in ``raw[6:0]`` the ops pushed since the last flush plus i, mod 128
   * - ``mshr``
     - ``lvf_icache_mshr`` and ``lvf_axi_read``, 4 MSHRs
     - ``abc pdr``, unbounded
     - 6: one MSHR per line, idle-only allocation, one read per ID, each
       beat to its owner, busy IDs equal waiting MSHRs, done within a cycle
       of the last beat
     - 2, see `MSHRs`_
   * - ``rq``
     - ``lvf_fetch_rq``, 4 requests
     - ``smtbmc yices``, k-induction (k = 6), unbounded
     - 14: live requests equal held ones, dead ones removed next cycle,
       order, pushes behind held ones, no replay of a killed request, count,
       pointers kept in FTQ order, the micro-op verdict flags match the
       reports, a served request is never replayed, a parked one replays
       only after its verdict, a served head leaves the queue, the demand
       walk owner is in the queue and, unless killed, waits for its walk
       with its verdict taken, and a served request never owns the walk
     - 9: F2 answers only the oldest held request, never one that waits in
       the queue, and parks only a held one, a push follows ``space``,
       pushed pointers are youngest, a pointer kill lies within one FTQ
       length, a replay is taken only when offered, a walk starts only for
       an unparked request that F2 sends to wait for it and whose micro-op
       lookup missed or was never made, and the micro-op cache reports a
       hit only for an undecided request. The micro-op reports are
       otherwise free

MSHRs
-----

The harness draws line 0 of a window from two tags and sets 0 to 3, line 1
from the next set, and the prefetch line from two tags and sets 0 to 7. The
proof assumes that the L2 sends beats only for a read it was sent, or for a
read in flight at reset until its ID is used again, and that a line 1 miss
comes only with a line 0 miss of another line, while its line is looked up
at F2.

What is not proved
------------------

* FTQ sizes other than 8, the 64-entry default included.
* FTQ progress beyond the send and the restart, completion by op, FTQ
  data. The request registers' start PCs are compared on bit 2 alone,
  because no control decision reads a start PC and every bit takes the same
  path. Simulation compares every bit.
* The instruction buffer beyond 7 cycles from reset, so the read pointer
  going round the end after a full buffer is checked only in simulation,
  and a delivery bound. No unbounded proof of the instruction buffer was
  obtained.
* MSHR lines other than the drawn ones, the grant fields, the fill data,
  merges, the prefetch reserve and L2 latency.
* Request-queue replay order, line waits, retries, faults, and F1 and F2 of
  ``lvf_fetch_mem``, which the assumptions replace. F2's parking of every
  undecided request (``served_parked_start_nothing``), its walk start rule
  (``walk_for_waiting_miss``) and the single hit report of the micro-op
  cache (``hit_only_undecided``) are checked only in simulation, and the
  walk owner proof rests on the last two.
* The return stack, the micro-op cache and the prefetcher, which have no
  proof.
* Behaviour outside the assumptions.

Walk owner
----------

A served head that is dropped stays the demand walk's owner until
``walk_done`` or a kill, so the ``rq`` proof shows that a served request
never owns the walk (``served_owns_no_walk``). The same properties run as
concurrent assertions in every top-level and memory-side test.

To see that they can fail, a copy of the tree in the build folder was given
a deliberate fault that keeps the owner after ``walk_done``. On that copy,
``make formal-rq`` failed induction, and a 24-step BMC of the same job run
with ``smtbmc --keep-going`` found ``walk_owner_waits`` false at step 6 and
``served_owns_no_walk`` false at step 10. The simulator replayed that
counterexample on the harness, with two more cycles out of reset so that
the last state is sampled, and both concurrent assertions fired. The replay
also reported the harness's reset assumption at time 0, before reset is
driven, and queue order and count in the first cycle after reset, which come
from the simulator's handling of ``disable iff`` (Tools, Notes) and not from
the fault.

In ``top_paging`` and ``top_uop_sfence`` on the faulted copy, only
``walk_owner_waits`` fired. Note that in the tests where the queue was
probed (``top_paging``, ``top_uop_sfence``, ``top_uop_paths`` and
``top_uop_evict``), no request was served while a walk had an owner.
``top_uop_evict`` serves requests but starts no walk, ``top_uop_paths`` does
neither, and the other two start walks but serve none. In simulation,
``served_owns_no_walk`` has therefore not yet been seen active.

Running the proofs
------------------

``make formal`` runs every job, and ``make formal-NAME`` one proof and its
cover job, each writing ``BUILD/formal/NAME_TASK/result``. A cover job
reaches the checker's cover points within 30 cycles for ``ftq``, 16 for
``ftq_progress``, 24 for ``ibuf`` and 20 for the others. A job fails on a
counterexample, an undecided or timed-out proof (1,800 s), an unreached
cover point, a tool error, or property counts that differ from its ``.sby``
file.

The longest jobs are ``ftq_cover`` and ``ftq`` (about 14 minutes each),
``ftq_progress`` (10) and ``ibuf`` (4).

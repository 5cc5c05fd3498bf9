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
     - 19: pointer order, no slot reuse before commit, held slots exactly
       [``commit_ptr``, ``bpu_ptr``), exactly-once commit, one send per
       entry, writeback in the live window, one redirect a cycle, one restart
       per kill, flush fields, handshakes
     - 5: a consume only with ``head_valid``, writebacks only of sent
       entries, in order and once per allocation, back-end redirects in
       [``commit_ptr``, ``ifu_wb_ptr``) or at ``ifu_wb_ptr`` with its
       writeback, s2 and s3 results for live entries
   * - ``ftq_progress``
     - ``lvf_ftq``, 8 entries
     - ``abc pdr``, unbounded
     - 2: an entry waiting at ``ifu_ptr`` is sent in the same cycle while
       ``req_ready`` is high and no redirect takes effect, and
       ``restart.valid`` follows a redirect in the next cycle
     - the 5 above and the 19 properties of ``ftq``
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
     - 12: live requests equal held ones, dead ones removed next cycle,
       order, pushes behind held ones, no replay of a killed request, count,
       pointers kept in FTQ order, the micro-op verdict flags match the
       reports, a served request is never replayed, a parked one replays
       only after its verdict, a served head leaves the queue
     - 7: F2 answers only the oldest held request, never one that waits in
       the queue, and parks only a held one, a push follows ``space``,
       pushed pointers are youngest, a pointer kill lies within one FTQ
       length, a replay is taken only when offered. The micro-op reports
       are free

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
  data.
* The instruction buffer beyond 7 cycles from reset, so the read pointer
  going round the end after a full buffer is checked only in simulation,
  and a delivery bound.
* MSHR lines other than the drawn ones, the grant fields, the fill data,
  merges, the prefetch reserve and L2 latency.
* Request-queue replay order, line waits, retries, faults, the walk owner,
  and F1 and F2 of ``lvf_fetch_mem``, which the assumptions replace, so
  F2's parking of every undecided request is checked only in simulation
  (``served_parked_start_nothing``). A served head that is dropped stays
  the demand walk's owner until ``walk_done`` or a kill, which is safe only
  while no served request owns a walk.
* Behaviour outside the assumptions.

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

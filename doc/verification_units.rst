Unit testbenches
================

The FTQ and the memory side each have a testbench of their own. Each one
drives the unit's ports the way its neighbours do, keeps a reference model
written from the specification, and compares every output in every cycle in
which the specification defines it. The reference models never look inside
the RTL. The expected values come from the model alone, and the design's
outputs are only compared with them.

Running the tests
-----------------

Every test is registered in the ``tests.mk`` of its folder and runs under
``make test`` with the rest. You run one test, all its seeds, with
``make test-NAME``, for example ``make test-ftq_full_queue``. Each run prints
its progress every 5,000 cycles, the number of times it reached each scenario
it needs, and a closing line ``PASS NAME seed N`` or ``FAIL NAME seed N``.
Every check reports through ``$error``, so the simulator's error count decides
the result.

The testbenches draw their stimulus from their own random generator. Its seed
is the simulator's first random number, so the seed that ``tests.mk`` gives
the simulator fixes the run. You can also give ``+seed=N`` directly. A cycle
watchdog ends a run that passes its cycle limit (``+cycles=N`` overrides it),
and a test fails when one of its scenarios was reached fewer times than it
needs.

Both testbenches also build under Verilator for coverage. Run them there with
``+verilator+error+limit+100000`` so that the first ``$error`` does not stop
the run.

FTQ testbench
-------------

The FTQ testbench (``dv/ftq``) instantiates ``lvf_ftq`` with 64 entries, or
with 8 when the list ``dv/ftq/ftq_tb_8.f`` defines
``LVF_FTQ_TB_ENTRIES``. Agents play the units around it:

.. list-table::
   :header-rows: 1

   * - Agent
     - Behaviour
   * - BPU
     - Enqueues one block per cycle at random, holds a block while
       ``enq_ready`` is low, and sends the s2 and s3 results one and two
       cycles after each enqueue, with random s2 and s3 overrides. It drops
       its pipeline on ``kill`` and restarts two cycles later at the target.
       It never overrides an entry that has been written back.
   * - IFU
     - Accepts fetch requests with random ``req_ready``, queues them with the
       redirect-cycle fetch of entry ``i + 1``, and writes entries back in
       order once ``chk_written`` is high. Most writebacks wait for
       ``chk_final``, and some go early. It draws random predecode results,
       marks the ops up to the block's current end valid, and raises IFU
       redirects and false hits at random.
   * - Back end
     - Holds every delivered op that is not committed, commits up to eight
       per cycle in order, and raises mispredicts (only on a control-flow op
       or the first offset of a fused jump) and flushes on random ops, with a
       random context and target.
   * - Commit unit
     - Consumes the head with random backpressure, never within three cycles
       of the entry's enqueue.
   * - PC reads and prefetcher
     - Read four live entries per cycle, often the entry being redirected in
       that very cycle, and take prefetch requests at random.

The reference model keeps the five pointers, ``early_sent``, every sub-queue
and state queue and the registered restart and PC read indices. In each cycle
it decodes the inputs in the priority order of the FTQ specification, works
out the outputs of the cycle from the state at its start, compares them, and
then moves to the next state.

.. list-table::
   :header-rows: 1

   * - Output
     - Compared
   * - ``enq_ready``, ``enq_ptr``, ``kill``
     - every cycle
   * - ``restart``
     - ``valid`` every cycle, the other fields when it is valid
   * - ``req_valid``, ``pf_req_valid``
     - every cycle, with pointer and start PC when valid
   * - ``flush``
     - ``valid`` every cycle; ``backend``, ``ptr``, ``refetch`` and
       ``target`` when valid; ``target_fault`` and ``target_cause`` for a
       back-end redirect
   * - ``chk_written``, ``chk_final``, ``chk_pred``
     - every cycle for the IFU's ``chk_ptr``, the last two when written
   * - ``head_valid``
     - every cycle, exactly: high when the head is complete, one cycle later
       when its predictor entry or meta was written in the cycle before
   * - ``head_*`` fields
     - whenever ``head_valid`` is high
   * - ``pcr_*``
     - every port, every cycle in which the registered index names a live
       entry

The testbench also keeps a ledger of allocations. An allocation handed to
the commit unit twice, or after a redirect or override killed it, fails the
test, and so does one that is never handed over by the end of the final
drain. The IFU agent fails the test when an entry is requested while its
earlier send is still queued.

Where the FTQ specification leaves a value open, the testbench does not
compare it. An s2 or s3 result that meets a redirect and writes only the
predictor entry and meta (a result for the redirected entry, or an override
for an older entry) leaves the entry's hit state uncompared, and in the
second case its final flag too, until the entry is written again.

IFU redirects never name the first offset of a fused jump, because the
specification does not say whether the fused-jump mapping applies to them.

FTQ tests
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Scenarios required
   * - ``ftq_random``
     - 30,000 cycles of mixed traffic, with commits nearly stopped in one
       stretch of 1,000 cycles out of four so that the queue fills
     - at least one override, IFU redirect, back-end redirect and redirect
       with all but one entry live
   * - ``ftq_overrides``
     - s2 overrides on 30% and s3 on 25% of results
     - 5 s3 overrides that meet an s2 result
   * - ``ftq_full_queue``
     - The back end stops committing until all entries but one are live, a
       back-end or IFU redirect hits the youngest entry, the first block
       after it takes the reserve and is written back, a second redirect hits
       it with every entry live, and commits resume after 40 cycles
     - 4 redirects with all but one entry live (2 of them IFU redirects), 4
       reserve takes, 4 redirects with every entry live (2 IFU), 40 cycles of
       enqueue held with every entry live
   * - ``ftq_priority``
     - Frequent overrides, IFU redirects and back-end redirects, and early
       writebacks
     - 5 cycles with a back-end redirect, an IFU redirect and an override, 5
       younger writebacks dropped by a back-end redirect, 5 back-to-back
       redirects
   * - ``ftq_early_send``
     - Frequent back-end and IFU redirects
     - 100 s1 writes of an entry sent early, 3 back-to-back redirects
   * - ``ftq_commit_once``
     - Slow commits and consumes
     - one entry handed over without ops
   * - ``ftq_fused``
     - 90% of eligible pairs fused, mostly mispredicts
     - 20 mispredicts mapped to the jump's offset
   * - ``ftq_pcr``
     - Every port reads the redirected entry in the redirect cycle
     - 100 such reads
   * - ``ftq_flush_empty``
     - Flushes, mostly at the first op of an entry
     - 20 entries handed over without ops
   * - ``ftq_noncanonical``
     - Half of the back-end targets not canonical for their context
     - 20 flushes with ``target_fault``
   * - ``ftq_reset``
     - Eight resets of 1 to 5 cycles in mid-traffic, each followed by an
       enqueue in the first cycle after reset
     - 8 enqueues in the first cycle after reset
   * - ``ftq_random_init``
     - ``ftq_random`` for 8,000 cycles from a random initial state of
       ``lvf_ftq``
     - as ``ftq_random``, except the redirect with all but one entry live
   * - ``ftq8_random``, ``ftq8_full_queue``, ``ftq8_priority``,
       ``ftq8_reset``
     - The same tests at 8 entries
     - as at 64 entries

``ftq_random_init`` starts ``lvf_ftq`` from a random two-state initial state,
through the ``@random-init=lvf_ftq`` option of its registration, so that the
test shows that reset alone brings the queue to a known state.

FTQ outline coverage
~~~~~~~~~~~~~~~~~~~~

The function points of the ten tasks in the XiangShan (Kunminghu) FTQ unit
verification task list map onto this testbench as follows.

.. list-table::
   :header-rows: 1

   * - Task
     - Function points
     - Where they are checked
   * - 1, sub-queues
     - fetch targets, redirect snapshots, predecode results, FTB entries
     - ``chk_pred``, ``req_start_pc``, ``pcr_*``, ``head_pred``,
       ``restart.snapshot``, ``head_snapshot``, ``head_pd``,
       ``head_ftb_entry`` and ``head_meta`` in every test
   * - 2, BPU results
     - enqueue condition, entry write, override flush, pointer repair
     - ``enq_ready`` and ``enq_ptr`` every cycle, ``ftq_full_queue``,
       ``ftq_overrides``
   * - 3, fetch requests
     - requests to the IFU and the prefetcher, false hit, flush, sent state
     - ``req_*``, ``pf_req_*``, ``head_false_hit``, ``flush``, the duplicate
       send check, ``ftq_early_send``
   * - 4, IFU writeback
     - predecode write, commit state, IFU errors
     - ``head_pd``, ``head_valid`` and ``head_has_ops``, IFU redirects with
       every reason
   * - 5, back-end redirect
     - truncation, resolution, restart
     - ``restart``, ``head_mispredict``, ``head_resolved_*`` and ``pcr_*``
       after every redirect
   * - 6, IFU redirect
     - redirect information, kill
     - ``kill`` and ``restart`` with ``backend`` 0
   * - 7, PC for the back end
     - PC read ports
     - ``pcr_*`` every cycle, ``ftq_pcr``
   * - 8, state changes by execution
     - mispredict state, back-end priority
     - ``head_mispredict``, ``ftq_priority``
   * - 9, pointer and state flush
     - pointer recovery, commit lanes
     - every pointer output after each redirect, commit lanes in every test
   * - 10, update and redirect to the BPU
     - redirect forwarding, block commit, training data, FTB entry
     - ``kill``, ``restart``, the allocation ledger and the ``head_*``
       fields. The FTB entry is built by the commit unit, so the FTQ's share
       is ``head_ftb_entry`` and ``head_ftb_hit``.

Some rules are not exercised:

* a writeback for an entry older than a back-end redirect, which cannot be
  driven legally, because the back end may only redirect entries that are
  already written back and the IFU writes back in order,
* a writeback for an entry younger than an override, and an override that
  pulls ``ifu_wb_ptr`` back, because the BPU agent always sends s3 two
  cycles after s1 and never meets a written-back younger entry,
* a back-end redirect for an entry that is not live, and commit lanes that
  name empty or committed offsets, which the port rules forbid.

The reference model follows the specification for all of them.

Memory-side testbench
---------------------

The memory-side testbench (``dv/mem``) instantiates ``lvf_fetch_mem`` with an
IFU driver, an AXI L2 model and a page walker model:

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - IFU driver
     - Sends windows with FTQ pointers in order, holds a request until it is
       accepted, drives random ``resp_ready``, kills younger-than or all, and
       sends a back-end redirect with a new context, ``fence.i`` or
       ``sfence.vma``, always with a kill of every request in flight.
   * - L2 model
     - Random ARREADY, random latency, two beats per read with random gaps,
       beats of different IDs interleaved at random, SLVERR and DECERR on a
       chosen beat of chosen lines. Line contents are a hash of the physical
       address and a version that a ``fence.i`` test increments. It can keep
       reads over a reset and return their beats afterwards.
   * - Walker model
     - Random ready and latency, answers from page tables of three address
       spaces (two Sv39, one Sv48) and global pages, with 4 KiB, 2 MiB,
       1 GiB and 512 GiB pages, X and U variations and walker page and
       access faults. It answers from the tables as they were when the walk
       was accepted, and can send responses that no walk asked for.

The reference computes, for each accepted request, the exception of each
line in the order of the memory-side specification (canonical address,
translation and X and U checks, PMP, AXI error) and the 34 bytes of the window.
The tests change the page tables only together with an ``sfence.vma`` that
covers the change, and the L2 contents only together with a ``fence.i``, so
a stale translation or a stale line shows up as wrong data.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Responses
     - In request order, exactly once, none for a killed request (not even in
       the kill cycle), pointer, address, both exceptions and the bytes of
       every line without an exception
   * - Held response
     - Unchanged while ``resp_ready`` is low, unless a kill removes it
   * - Hit latency
     - ``resp_valid`` exactly two cycles after acceptance for windows marked
       as hits (resident lines and ITLB entries, or exceptions alone, no AXI
       traffic, ``resp_ready`` high)
   * - Progress
     - The oldest request answered within 4,000 cycles
   * - AXI
     - Burst fields, line alignment, ARPROT bits 2 and 1, ARVALID and its
       payload held until ARREADY, one read per ID, RREADY high out of reset
   * - AXI reads
     - Every line read belongs to a request whose translation and PMP check
       allow it, and ARPROT bit 0 matches the privilege of a request for it
   * - Walker
     - Request held until ready, one walk per ID, mode Sv39 or Sv48, root
       and ASID of an existing address space, Sv39 VPN sign-extended, no
       prefetch walk before a block was offered to the prefetcher
   * - Prefetcher
     - ``pf_req_ready`` low in reset, before ``init_done`` and while
       ``cfg.prefetch`` is 0, and no prefetch event while three or more reads
       are outstanding
   * - Reset
     - ``req_ready``, ``resp_valid``, ARVALID, RREADY and the walker request
       low in every reset cycle, ``init_done`` low from the second reset
       cycle, ``req_ready`` low until ``init_done``, no ``parity_error``

Memory-side tests
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Scenarios required
   * - ``mem_smoke``
     - Sequential windows in machine mode, twice
     - none
   * - ``mem_hit_offsets``
     - Windows at every even ``vaddr[5:0]`` over four resident lines, in
       machine mode, Sv39 user mode and inside a 2 MiB page, with no AXI read
       allowed
     - 384 hits answered in two cycles
   * - ``mem_miss_merge``
     - One cold line, three windows on one line, a window over two cold
       lines, ten cold lines each fetched twice with slow L2, six crossing
       windows over seven cold lines, each with its exact number of reads
     - four reads outstanding at once
   * - ``mem_random``
     - Random windows, contexts, kills, AXI errors, spurious walker
       responses and backpressure
     - AXI error beats, spurious responses, interleaved data, 20 kills
   * - ``mem_kill``
     - Frequent younger-than and all kills with slow L2
     - 10 kills while a response is valid, 10 requests accepted in a kill
       cycle
   * - ``mem_backpressure``
     - ``resp_ready`` high 5% to 60% of cycles
     - 100 held responses
   * - ``mem_fence_i``
     - Six rounds of resident lines, misses in flight, new code in the L2 and
       a ``fence.i``; every line must be read again
     - 4 ``fence.i`` with fills in flight
   * - ``mem_sfence``
     - ``sfence.vma`` by address, by ASID, by both and for all, global pages,
       a 1 GiB page, walks in flight and a response in the redirect cycle
     - 4 responses in the ``sfence.vma`` cycle, 8 walks in flight at one;
       no walk for global pages after an ASID ``sfence.vma``, none for
       another ASID's pages
   * - ``mem_faults``
     - Every page kind in every space and privilege, windows crossing into
       faulting pages and AXI error lines
     - 2 AXI error beats
   * - ``mem_pmp``
     - Directed TOR, NA4, NAPOT and locked entries in machine, supervisor
       and user mode, 40 random configurations, PMP on translated fetches
     - 100 windows with exceptions
   * - ``mem_noncanonical``
     - Windows at and across the canonical edges of bare, Sv39 and Sv48
       mode, in supervisor and user mode
     - 40 exceptions answered in two cycles
   * - ``mem_reset``
     - Six resets of 1 to 6 cycles with reads and walks in flight, stale
       beats and responses afterwards, a request in the first cycle after
       reset
     - 6 requests in the first cycle, one stale read beat
   * - ``mem_itlb_modes``
     - An emptied ITLB filled with global pages in Sv39 and Sv48, then pages
       of one ASID in both modes, then four switches between the modes
     - 8 returns to a mode with no walk
   * - ``mem_fill_wait``
     - 12 cold lines and 6 ITLB misses, one request at a time, with slow L2
       and walker; ``req_ready`` checked while a request waits, and each
       answer no earlier than its line's last beat allows
     - 400 cycles with a request waiting
   * - ``mem_prefetch``
     - Prefetches of cold and resident lines, prefetches that race demand
       misses to the same lines, prefetches behind four busy MSHRs, the
       enable cleared and set again, resets with prefetches in flight and a
       block offered in the first cycle after each, back-end redirects with
       prefetches in flight. Exact read and event counts, and the prefetched
       lines hit
     - 60 blocks taken, a prefetch event with a read outstanding, three
       blocks offered in the first cycle after a reset
   * - ``mem_prefetch_walk``
     - Sv39 prefetch walks with ID 1, walks that fault or give no execute
       permission, a prefetch while the prefetch walk is busy, and an
       ``sfence.vma`` by ASID during a prefetch walk whose answer arrives
       after it. The demand fetch that follows must walk again exactly when
       the prefetch walk installed nothing
     - 12 prefetch walks
   * - ``mem_random_init``
     - ``mem_random`` with ``lvf_fetch_mem`` started from a random
       two-state initial state (``@random-init=lvf_fetch_mem``)
     - as ``mem_random``

The memory-side testbench does not inject parity errors, because no port
reaches the arrays. The parity path and ``parity_error`` are exercised by the
top-level ``top_parity_*`` tests, which flip bits in the array models. Hit and miss are counted only in directed tests where no line can
have been replaced. Random traffic checks data, exceptions and order but not
the number of reads.

Return stack testbench
----------------------

The return stack testbench (``dv/ras``) drives ``lvf_ras`` alone, as the BPU
would: one s2 block, s3 override or restart per cycle, and a commit of the
oldest block beside it, with s1 held while ``full`` is high. A restart
replays the snapshot that ``s1_state`` gave for its block. The reference
keeps the speculative slots, the pointers, ``top``, ``bos`` and the committed
ring by the rules of the branch prediction unit's document, section Return
stack, and the testbench reads only the unit's ports. Before every edge it
checks:

* ``s2_top`` against the reference top,
* ``s1_state`` against the reference state after the s2 action, where a
  ``tosr`` that is not both valid and live counts as no pointer, because its
  value is then left open,
* ``full`` against ``tosw - bos`` being 32,
* ``s3_top``, whenever s3 holds the block that s2 had in the cycle before,
  against the top before that block.

``s2_top``, ``s1_state`` and ``full`` are not checked in a cycle with a
restart or an s3 override, because the block in s1 and s2 is then dropped
and the description defines no value for them. ``commit_count`` cannot be
seen at the ports, because the speculative side reads the committed ring at
``ssp`` whatever the count. The count is checked by the top-level call-stack
check. Committed entries are seen only when a pop takes its top from the
committed ring.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Must reach
   * - ``ras_random``
     - Random pushes, pops, pop then push, s3 overrides, restarts and
       commits at depths up to 30, with phases of held commits and five
       resets in mid-traffic, seeds 1 to 6
     - the full stall, 1,000 ``s2_top`` and 100 ``s3_top`` checks, and 100
       tops from the committed ring
   * - ``ras_deep``
     - Committed chains up to 45 deep, seeds 1 to 4. Returns past the 32
       kept calls read the entries that younger calls overwrote, and their
       tops are checked exactly.
     - a committed chain deeper than 32, and the checks above

Faults planted in the reference models
--------------------------------------

To show that the checks can fail, these deliberate test bugs were applied one
at a time to copies of the reference models (never to the RTL), and the
named test was run on seeds 1 and 2 on each copy. Every one was caught on at
least one seed, and the copies were then deleted. This was done by hand and
is not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test
   * - Reserve entry not kept
     - ``ftq_full_queue``
   * - ``ifu_ptr`` not advanced with ``bpu_ptr`` on the early-sent write
     - ``ftq_random``
   * - Fused jump not mapped
     - ``ftq_fused``
   * - A flush keeps its own offset
     - ``ftq_flush_empty``
   * - Sv39 target canonical from bit 39
     - ``ftq_noncanonical`` (seed 1)
   * - Override leaves ``ifu_ptr``, or ``pf_ptr``, where it was
     - ``ftq_overrides``, through the model's own pointer-order check
   * - IFU redirect wins over a back-end redirect
     - ``ftq_priority``
   * - s3 result for the redirected entry not written
     - ``ftq_priority``
   * - PC read of the wrong slot, or one cycle late
     - ``ftq_pcr``
   * - Restart snapshot from the wrong slot
     - ``ftq_random``
   * - Head complete before writeback
     - ``ftq_random``
   * - Mispredict bits kept on truncation
     - ``ftq_random``
   * - s2 sets the final flag
     - ``ftq_random``
   * - Meta expected without an s3 write
     - ``ftq_priority``
   * - Back-end redirect sets no early send
     - ``ftq_random``
   * - Reset keeps ``early_sent``
     - ``ftq_reset``
   * - ``taken_is_rvc`` kept after a redirect
     - ``ftq_random``
   * - Head shown in the cycle after its predictor entry was written
     - ``ftq_random``
   * - NAPOT region one bit short, lock ignored in machine mode, TOR bounds
       keeping bits 3:0, PMP on the virtual address
     - ``mem_pmp``
   * - Sv39 address canonical from bit 39
     - ``mem_noncanonical``
   * - Line 1 ignores a fault on line 0, supervisor fetch of a user page
       allowed, AXI errors not expected, walker access fault as page fault
     - ``mem_faults``
   * - Superpage offset from the walker's PPN, walk from a fixed root
     - ``mem_random``
   * - Hit expected in three cycles, line 1 bytes from line 0
     - ``mem_hit_offsets``
   * - Kill removes the older requests
     - ``mem_kill``
   * - Stale code expected after ``fence.i``
     - ``mem_fence_i``

Unit testbenches
================

The FTQ, the memory side and the return stack each have a testbench that
drives the unit as its neighbours do and compares every output the
specification defines with a model written from that specification.

Running the tests
-----------------

You run one test, all its seeds, with ``make test-NAME``. A run prints the
count of each scenario it needs and ``PASS NAME seed N`` or
``FAIL NAME seed N``. An ``$error`` or a scenario reached too few times fails
it. ``+cycles=N`` sets the watchdog. Under Verilator, add
``+verilator+error+limit+100000``.

FTQ testbench
-------------

``dv/ftq`` holds ``lvf_ftq`` with 64 entries, or 8 with ``ftq_tb_8.f``.
Agents play its neighbours with random overrides, redirects, early writebacks
and backpressure, and the model follows the FTQ specification's priority
order. An allocation ledger fails an allocation handed to the commit unit
twice, after a kill, or never.

The specification leaves open the hit state, and for an override of an older
entry the final flag, of an entry whose result met a redirect, until it is
written again. IFU redirects never name a fused jump's first offset, and no
writeback passes a redirect or override.

The BPU agent overrides only the block of its s2 or s3 stage and only
before its writeback, as a real BPU does. ``ftq_older_override`` also drives
s2 and s3 overrides of the block two before ``ifu_ptr`` or, one time in
three, two before ``ifu_wb_ptr``, in cycles when those pointers hold. Only
these overrides pull back a pointer that holds. When the block is written
back, the back end drops the ops of the younger blocks with the override.

Memory-side testbench
---------------------

``dv/mem`` holds ``lvf_fetch_mem`` with an IFU driver, an L2 model (errors,
interleaving, data hashed from address and version) and a walker model (three
address spaces, all page sizes, faults, unrequested responses). The model
gives each line's exception in the memory-side specification's order and the
window's 34 bytes. Tables and L2 data change only with a covering
``sfence.vma`` or ``fence.i``. Checks cover order, data, two-cycle hits, the
AXI and walker handshakes, and that every read is allowed. Parity errors are
not injected (``top_parity_*`` covers them), and read counts are checked only
in directed tests.

Return stack testbench
----------------------

``dv/ras`` drives ``lvf_ras`` against a model of the branch prediction unit's
document, Return stack. ``s2_top``, ``s1_state``, ``full`` and ``s3_top`` are
checked except in restart or s3 override cycles, where they are open.
``commit_count`` is not visible at the ports.

Tests
-----

======================  =======  =====================================
Test                    Seeds    Reaches
======================  =======  =====================================
``ftq_random``          1-3      every redirect kind, 63 entries live
``ftq_overrides``       1-2      s3 overrides meeting s2 results
``ftq_older_override``  1-2      50 s2 and 50 s3 overrides of an older
                                 block that ``ifu_ptr`` and ``pf_ptr``
                                 passed, with both holding, and 20 of a
                                 written-back block while ``ifu_wb_ptr``
                                 holds
``ftq_full_queue``      1-2      reserve takes, redirects with 64 live
``ftq_priority``        1-2      three redirect sources in one cycle
``ftq_early_send``      1        100 early-sent s1 writes
``ftq_commit_once``     1        an entry without ops
``ftq_fused``           1        20 mapped fused mispredicts
``ftq_pcr``             1        100 reads in the redirect cycle
``ftq_flush_empty``     1        20 entries without ops
``ftq_noncanonical``    1        20 ``target_fault`` flushes
``ftq_reset``           1-2      8 enqueues right after reset
``ftq_random_init``     1-2      ``ftq_random`` from random state
``ftq8_random``         1-2      as at 64 entries
``ftq8_*`` others       1        full queue, priority, reset
``mem_smoke``           1        sequential machine-mode windows
``mem_hit_offsets``     1-2      384 two-cycle hits
``mem_miss_merge``      1-2      exact reads, four outstanding
``mem_random``          1-4      errors, unrequested responses, kills
``mem_random_init``     1-2      ``mem_random`` from random state
``mem_kill``            1-2      kills of valid responses
``mem_backpressure``    1-2      100 held responses
``mem_fence_i``         1-2      ``fence.i`` with fills in flight
``mem_sfence``          1-2      responses in the ``sfence.vma`` cycle
``mem_faults``          1-2      every page kind and privilege
``mem_pmp``             1-2      TOR, NA4, NAPOT, locks
``mem_noncanonical``    1        40 canonical-edge exceptions
``mem_reset``           1-2      first-cycle requests, stale beats
``mem_itlb_modes``      1-2      Sv39 and Sv48 switches
``mem_fill_wait``       1-2      400 cycles of a waiting request
``mem_prefetch``        1-2      60 blocks, demand races
``mem_prefetch_walk``   1-2      12 prefetch walks
``ras_random``          1-6      the full stall, committed-ring tops
``ras_deep``            1-4      chains 45 deep
======================  =======  =====================================

Faults planted in the reference models
--------------------------------------

These deliberate test bugs are applied alone to model copies, by hand, and
each fails its test on seed 1 or 2.

=======================  ==============================================
Test                     Planted faults
=======================  ==============================================
``ftq_random``           early-sent ``ifu_ptr`` kept, wrong snapshot
                         slot, early head, truncation keeps mispredict,
                         s2 sets final, no early send on redirect,
                         ``taken_is_rvc`` kept, late head
``ftq_priority``         IFU redirect wins, s3 result dropped, meta
                         without s3
``ftq_*`` others         no reserve entry, fused jump unmapped, flush
                         keeps offset, Sv39 canonical from bit 39,
                         override keeps pointers, PC read late,
                         reset keeps ``early_sent``
``mem_pmp``              NAPOT short, lock ignored, TOR bits 3:0 kept,
                         PMP on virtual address
``mem_faults``           line 0 fault ignored, user page allowed, AXI
                         errors ignored, access fault as page fault
``mem_*`` others         Sv39 canonical from bit 39, superpage offset,
                         fixed root, three-cycle hit, wrong line bytes,
                         kill of older requests, stale code
=======================  ==============================================

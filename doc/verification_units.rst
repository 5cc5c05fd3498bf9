Unit testbenches
================

The FTQ, memory side and return stack testbenches compare every specified
output with a model.

Running the tests
-----------------

``make test-NAME`` runs one test with all its seeds and prints
scenario counts and ``PASS NAME seed N`` or ``FAIL NAME seed N``. An
``$error`` or a short scenario count fails it. ``+cycles=N`` sets
the watchdog. Under Verilator, add ``+verilator+error+limit+100000``.

The unit testbenches share ``tb_rng`` and the test seed ``run_seed``
(``dv/common/lvf_tb_common_pkg.sv``), drawn once from the simulator's seed
before any process runs, and, but for the memory side,
``dv/common/lvf_tb_run.svh`` and ``lvf_tb_watchdog.svh``.

FTQ testbench
-------------

``dv/ftq`` holds ``lvf_ftq`` with 64 entries (8 with ``ftq_tb_8.f``, 4 with
``ftq_tb_4.f``).
Agents drive random overrides, redirects, early writebacks and
backpressure. The model follows the specified priority order.
A ledger fails an allocation sent to commit twice, after a kill, or never.

For an entry whose result met a redirect, the hit state, and after an
older-entry override the final flag, stay open until it is rewritten. In
random traffic, IFU redirects never name a fused jump's first offset, and no
writeback passes a redirect or override.

The BPU agent overrides only the block of its s2 or s3 stage, before its
writeback. ``ftq_older_override`` also overrides the block two before
``ifu_ptr`` or, one time in three, two before ``ifu_wb_ptr``, while those
pointers hold. After that block's writeback, the back end drops the younger
blocks' ops.

``ftq_override_writeback`` and ``ftq_head_unwritten`` script the inputs of
each cycle, and the model still checks every output. The IFU and prefetcher
are always ready, and the commit unit consumes every head shown. The BPU side
keeps to the FTQ's rules rather than the BPU pipeline's, so a result or an
override can name any live entry, and an s3 result can come after the
entry's writeback. ``ftq_override_writeback`` also checks the flush, kill,
restart and ``bpu_ptr`` of the override cycle against the FTQ document,
Priority in one cycle, and ``ftq_head_unwritten`` checks the head fields of
the entry that no result wrote against the FTQ document, Commit. After its
scripted rounds, ``ftq_head_unwritten`` runs random traffic that drops three
s3 results in ten.

Memory-side testbench
---------------------

``dv/mem`` holds ``lvf_fetch_mem`` with an IFU driver, an L2 model (errors,
interleaving, data hashed from address and version) and a walker model (three
address spaces, all page sizes, faults, unrequested responses). The model
gives each line's exception in the specified order and the
window's 34 bytes. Tables and L2 data change only under a covering
``sfence.vma`` or ``fence.i``. Order, data, two-cycle hits, the AXI and
walker handshakes and read permission are checked. Parity is left to
``top_parity_*`` and read counts to the directed tests.

Return stack testbench
----------------------

``dv/ras`` checks ``lvf_ras`` against a model of the branch prediction
unit's document, Return stack. ``s2_top``, ``s1_state``, ``full`` and
``s3_top`` are open in restart and s3 override cycles. ``commit_count`` is not
visible at the ports.

Tests
-----

==========================  =======  =====================================
Test                        Seeds    Reaches
==========================  =======  =====================================
``ftq_random``              1-3      every redirect kind, 63 entries live
``ftq_overrides``           1-2      s3 overrides meet s2 results
``ftq_older_override``      1-2      50 s2 and 50 s3 older-block overrides,
                                     20 of a written-back block
``ftq_full_queue``          1-2      reserve takes, redirects with 64 live
``ftq_priority``            1-2      three redirect sources in one cycle
``ftq_early_send``          1        100 early-sent s1 writes
``ftq_commit_once``         1        an entry without ops
``ftq_fused``               1        20 mapped fused mispredicts
``ftq_pcr``                 1        100 reads in the redirect cycle
``ftq_flush_empty``         1        20 entries without ops
``ftq_noncanonical``        1        20 ``target_fault`` flushes
``ftq_reset``               1-2      8 enqueues right after reset
``ftq_random_init``         1-2      from random state
``ftq8_random``             1-2      as at 64 entries
``ftq8_*`` others           1        full queue, priority, reset
``ftq_override_writeback``  1        at 4 entries, 32 s2 and s3 overrides
                                     of entry k with a writeback of
                                     k + 1, k or k - 1 in their cycle
``ftq_head_unwritten``      1-2      at 4 entries, 6 heads that no result
                                     wrote over old RAM contents, 20 in
                                     random traffic
``mem_smoke``               1        sequential machine-mode windows
``mem_hit_offsets``         1-2      384 two-cycle hits
``mem_miss_merge``          1-2      exact reads, four outstanding
``mem_random``              1-4      errors, unrequested responses, kills
``mem_random_init``         1-2      from random state
``mem_kill``                1-2      kills of valid responses
``mem_backpressure``        1-2      100 held responses
``mem_fence_i``             1-2      ``fence.i`` with fills in flight
``mem_sfence``              1-2      responses in the ``sfence.vma`` cycle
``mem_faults``              1-2      every page kind and privilege
``mem_pmp``                 1-2      TOR, NA4, NAPOT, locks
``mem_noncanonical``        1        40 canonical-edge exceptions
``mem_reset``               1-2      first-cycle requests, stale beats
``mem_itlb_modes``          1-2      Sv39 and Sv48 switches
``mem_fill_wait``           1-2      a 400-cycle wait
``mem_prefetch``            1-2      60 blocks, demand races
``mem_prefetch_walk``       1-2      12 prefetch walks
``ras_random``              1-6      the full stall, committed-ring tops
``ras_deep``                1-4      chains 45 deep
==========================  =======  =====================================

Faults planted in the reference models
--------------------------------------

These deliberate test bugs are applied one at a time to model copies, and
each fails its test on seed 1 or 2.

=======================  ==============================================
Test                     Planted faults
=======================  ==============================================
``ftq_random``           early-sent ``ifu_ptr`` kept, wrong snapshot
                         slot, early or late head, truncation keeps
                         mispredict, s2 sets final, no early send on
                         redirect, ``taken_is_rvc`` kept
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

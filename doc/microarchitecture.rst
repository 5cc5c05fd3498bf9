Lavenham-FE microarchitecture
=============================

The front end is decoupled. The branch prediction unit (BPU) runs ahead and
writes one fetch block per cycle into the fetch target queue (FTQ). The IFU
reads blocks from the FTQ in order, fetches them through the ITLB and the
instruction cache or takes their ops from the micro-op cache, checks them
against their prediction and places the ops in the instruction buffer
(IBuffer), which delivers up to eight per cycle. Back-end commits retire FTQ
entries, and the commit unit trains every predictor once per block.

Units
-----

================= ============================================ ==============================================
Unit              Modules                                      Job
================= ============================================ ==============================================
BPU               ``lvf_bpu``, ``lvf_bpu_history``,            s0 to s3 prediction, histories with a
                  ``lvf_nlp``, ``lvf_ubtb``, ``lvf_ftb``,      snapshot per FTQ entry
                  ``lvf_bimodal``, ``lvf_tage_sc``,
                  ``lvf_local``, ``lvf_ras``, ``lvf_ittage``
FTQ               ``lvf_ftq`` and its sub-queues               64 entries, pointers, redirects, PC read
                                                               ports
Commit and update ``lvf_commit``                               FTB entry build, one training packet per
                                                               block
Memory side       ``lvf_fetch_mem``, ``lvf_itlb``,             translation, protection, 64 KiB cache,
                  ``lvf_pmp``, ``lvf_icache``,                 four MSHRs, AXI reads
                  ``lvf_icache_mshr``, ``lvf_axi_read``
IFU               ``lvf_ifu``, ``lvf_ifu_decode``,             F0 to F5, predecode, expansion, fusion,
                  ``lvf_predecode``, ``lvf_rvc_expand``,       check, IFU redirects, merge of the two
                  ``lvf_fusion``, ``lvf_ifu_check``,           fetch paths
                  ``lvf_ifu_enqueue``, ``lvf_ifu_request``,
                  ``lvf_fetch_merge``
Micro-op cache    ``lvf_uop_cache``, ``lvf_uop_lookup``,       2,048 ops in 256 lines, lookup in U0 to U3,
                  ``lvf_uop_fill``, ``lvf_uop_context``,       fill one line a cycle
                  ``lvf_uop_state``
IBuffer           ``lvf_ibuf``                                 48 entries, 16 in, 8 out
Registers         ``lvf_regs``, ``lvf_regs_counters``          APB slave, configuration, status, counters
================= ============================================ ==============================================

Units connect through the interfaces in ``rtl/if``. Types shared by more than
one unit are in ``lvf_pkg``, and the predictor state that the FTQ stores
without reading it is in ``lvf_bpu_pkg``.

Fetch blocks
------------

A block starts at any 2-byte aligned PC and holds the instructions whose
first parcel lies in the next 32 bytes, so a fetch reads a 34-byte window.
Its prediction (``block_pred_t``) ends it in one of two ways:

* taken: the control-flow instruction at ``taken_offset`` is the last, and
  the next block starts at ``next_pc``,
* not taken: the block holds the ops that start before parcel
  ``min(fall_through, 16)``, and the next block starts at
  ``start_pc + 2 * fall_through``. ``fall_through`` is 16 without an FTB hit
  and never 0.

A 4-byte op at parcel 15 of a not-taken block with ``fall_through`` 16
spills into the next block, which then skips its first parcel (see the IFU's
document, Spill and skip).

Flow of a block
---------------

s1 writes the block's prediction and snapshot into the FTQ entry at
``bpu_ptr``, and s2 and s3 write it again one and two cycles later with their
prediction, FTB entry and meta. An s2 or s3 override rewrites the entry, pulls ``bpu_ptr`` and ``ifu_ptr``
back to the next entry and kills the younger fetches, while the entry's own
fetch goes on. It costs one cycle at s2 and two at s3 (see the FTQ's
document, Overrides).

The IFU fetches entries in order from ``ifu_ptr``. The check stage in F5
lets a block leave only once its prediction is final, and raises an IFU
redirect for a false hit, a missed ``jal`` or return, a wrong direct target
or a not-taken end that cuts an op, counting a fused pair as one op (see the
IFU's document, Check stage). An unpredicted indirect jump ends the block and
is resolved by the back end.

The commit lanes mark offsets committed. The head entry completes when it
is older than ``ifu_wb_ptr`` and every valid offset is committed, and the
commit unit takes one complete entry per cycle. An entry with no valid
offset commits without training.

Redirects
---------

A back-end redirect arrives in cycle 0. The FTQ kills every BPU stage, flushes
the fetch side, truncates the redirected entry ``i``, records the resolution
and sets its pointers to ``i + 1``. The IFU fetches the target in cycle 0 as
entry ``i + 1``. In cycle 1 the FTQ restarts the BPU with the target, entry
``i``'s snapshot and prediction and the redirecting instruction, and the BPU
restores its histories and return stack and runs s0 on the target in that
cycle. In cycle 2 s1 writes entry ``i + 1``, well before the block reaches the
check stage.

An IFU redirect is handled alike, but the IFU starts the target fetch
itself and the IBuffer keeps its ops. It acts in the cycle after the check
stage decides it, from the register that holds the writeback, so cycle 0 is
that cycle. A back-end redirect wins over an IFU
redirect, which wins over an s3 and then an s2 override (see the FTQ's
document, Priority in one cycle).

Reset and initialization
------------------------

Every control flop is reset. Arrays in SRAM are cleared by a walk after
reset, at most 2,048 cycles long. Each unit with a walk raises its own
``init_done``, and the BPU starts at ``boot_pc`` when all are done.

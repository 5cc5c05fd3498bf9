Lavenham-FE verification
========================

The top-level testbench runs ``lvf_top`` on bare-metal RV64GC programs and
checks every op at its ports against a reference model written in C from the
interface specification and the program's committed-instruction trace. The
requirements name Spike for the trace, but no package registry available
here serves it, so QEMU (``qemu-system-riscv64`` from Debian's
``qemu-system-misc``) takes its place.

Running the tests
-----------------

================================================== ==========================================
Target                                             Runs
================================================== ==========================================
``make test``, ``make test-NAME``                  every test, or every seed of one, in
                                                   ``build/tests/NAME/seedN``
``make test-model``                                the model's RVC expander against the GNU
                                                   assembler on all 49,152 encodings
``make vl-smoke``, ``vl-test``, ``vl-test-NAME``   see Running under Verilator
``make coverage``                                  see Coverage
================================================== ==========================================

For a build without a unit, ``TOP_ABSENT="pf perf"``,
``LVF_UOP_ARGS=+uop_absent=1``, ``TOP_NO_RAS=1`` and ``TOP_NO_TAGE=1`` skip
its checks, and its counters must read 0.

Programs and traces
-------------------

The programs in ``dv/tests/cases`` run from 0x8000_0000 in 128 MiB of RAM
and end by writing QEMU's test finisher at 0x10_0000 (0x5555 passes, 0x3333
fails). Generators write the benchmark loop and the random programs.
``make_trace.py`` runs QEMU with one instruction per translation block and
writes the trace, one hexadecimal record a line.

====== ================================================ ==========================
Record Fields                                           Meaning
====== ================================================ ==========================
``C``  priv, satp, pmpcfg0, pmpcfg2, pmpaddr0 to 15     context from here on
``I``  pc, bits                                         retired instruction
``X``  pc, bits, cause                                  trapping instruction
``F``  pc, cause, second half                           fetch fault
``S``  address, size, data                              store of the last ``I``
``D``  taken                                            direction of the last ``I``, a
                                                        branch to the next instruction
``B``  fence.i, sfence, address and ASID, each with a   flush after the last ``I``
       valid bit
``E``                                                   end of the program
====== ================================================ ==========================

Programs use no atomics, which the image does not follow. The data of a
floating-point store comes from QEMU's FP registers, which are logged only
for the programs listed in ``FP_STORES`` of ``build_case.py``, and a store
in any other program fails its build. A branch to the next instruction
reaches it either way, so its direction is read from QEMU's registers and
written as a ``D`` record.

``rvc_forms`` (``gen_rvc_forms.py``) executes every legal compressed
encoding of the model's expander except the control forms, with the HINTs
and the FP loads and stores. ``c.j`` jumps forward by each power of two
from 2 to 1,024 and back by each from 2 to 2,048. ``c.beqz`` and ``c.bnez``
branch forward by each from 2 to 128 and back by each from 2 to 256 through
every ``rs1'`` register, taken and not taken. ``c.jr`` and ``c.jalr`` jump
through x1 to x31, and one ``c.ebreak`` traps to a handler that returns past
it. The code is split into chunks of at most 384 encodings, and each chunk
runs twice, so that the micro-op cache can serve the second pass. The first
pass is entered by a jump, which starts its blocks at the same PCs as those
of the second. Every load and store has its base register set from ``la`` or
from a copy just before it, and the stores go to a data block that is never
fetched.

The program then executes reserved encodings, each of which traps as an
illegal instruction (``mcause`` 2). The generator groups the encodings that
the model's expander calls reserved by quadrant and funct3, which gives eight
classes: ``c.addi4spn`` with a zero immediate, quadrant 0 funct3 100,
``c.addiw`` with ``rd`` 0, ``c.lui`` and ``c.addi16sp`` with a zero
immediate, the reserved ``c.subw`` and ``c.addw`` row, ``c.lwsp`` and
``c.ldsp`` with ``rd`` 0, and ``c.jr`` with ``rs1`` 0. The bits that vary
within a class are its fields. The walk takes them all clear, each set alone
and all set, which makes 59 encodings (the generator prints the count). Part
of quadrant 0 funct3 100 and of the reserved row are Zcb instructions, which
QEMU's default CPU does not implement, so they trap there as well. The
handler checks ``mepc`` against a table of the trap sites and returns past
the 2-byte parcel. The reserved chunk also runs twice, because a reserved
encoding raises no fetch exception and its block is filled like any other
(Fetch unit and instruction buffer, Fill). Note that ``UOP_HITS`` is counted
over the whole run, so no test shows which reserved ops of the second pass
came from the micro-op cache.

After the trace is written, ``check_rvc_forms.py`` counts the encodings,
control cases and illegal-instruction traps it executes. It fails the build,
and with it both tests, when an encoding or case is missing, when a reserved
encoding of the walk traps fewer than twice, or when any reserved encoding
retires, traps with another cause or lies outside the walk.

Reference model
---------------

The model (``dv/model``, over DPI) has its own memory image, RVC expander,
fusion detector, Sv39, Sv48 and PMP. Every op must have a consistent RVC
flag, encoding, expansion and fusion, and a pair that the fusion rules join
is fused while ``CTRL.FUSION`` stays set. An op without an exception whose
``dlv_raw`` is a compressed encoding that the model's expander calls reserved
must carry that encoding's 16 bits, zero-extended, in ``dlv_inst``, on every
path. The model prints how many such ops it checked and how many of them were
on the correct path. The first op after reset or a redirect is at the full
64-bit target. Correct-path ops follow the trace and the final prediction,
with the trace's exceptions or an injected error. FTQ pointers and offsets
move in order, never repeat while live and stay within 64 entries of the
oldest uncommitted op. ``start_pc + 2 * offset``,
sign-extended from 50 bits, equals the PC, a PC beyond 50 bits is a fault at
offset 0, and no op follows a fault in its entry. Committed ops equal the
trace. A committed return that the return stack still holds was predicted to
the top of the call stack, unless ``CTRL.RAS`` was clear after the back-end
redirect before it.

Behavioral back end and peers
-----------------------------

The back end (``lvf_tb_backend``) reads each entry's final prediction from
the cycle after its first op transfers, resolves control-flow ops after a
random delay, and commits up to eight ops a cycle. It redirects on a wrong
direction or target, at the oldest trapping op, and after ``fence.i``,
``sfence.vma``, ``satp`` and PMP writes, ``mret`` and ``sret``. In every test
it also checks each op of a correct-path entry against the prediction it read
before any redirect named the entry. Every instruction of the op, a fused
pair's second included, must start at or before the taken offset, or before
the next PC when the entry is predicted not taken, and that next PC must lie
2 to 34 bytes after the start PC. The L2 model (``lvf_tb_axi``) interleaves
IDs, and the walker model (``lvf_tb_walker``) can answer stale. The testbench
checks that no port is active from the first clock edge of a reset until it
ends, requests hold until accepted, APB accesses have no wait state,
``STATUS.INIT_DONE`` reads 0 in the first cycle after reset and
initialization ends within 2,048 cycles. A run with no commit for 20,000
cycles fails.

================================================ ==========================================
Plusargs                                         Effect
================================================ ==========================================
``stall_pct``, ``commit_*``                      delivery and commit stalls and width
``resolve_*``, ``replay_permille``               resolution delay, refetches, replays
                                                 (also ``redirect_again_*``)
``full_queue_*``                                 commit held to 63 live, two redirects
``axi_*``, ``ptw_*``                             latency, backpressure, errors, stale
                                                 answers after reset
``ctrl``, ``ctrl_toggle_*``, ``resets``          ``CTRL`` writes, resets in mid-traffic
``measure``, ``*_limit``, ``*_min``, ``*_max``   measurements and their bounds
``reach``, ``reach_min``, ``*_reach``            the scenario a test must reach
``parity_*``, ``pf_*``, ``perf_*``, ``uop_*``    the monitors below
================================================ ==========================================

``@random-init=lvf_top`` randomizes the block's start state.

Monitors
~~~~~~~~

================================================= ==========================================
Monitor                                           Fails when
================================================= ==========================================
``lvf_tb_ras`` (every test)                       the committed return stack (the branch
                                                  prediction unit's document, Observation
                                                  for verification) differs from the
                                                  trace's call stack
``lvf_tb_train`` (every test)                     a committed block is not trained once, in
                                                  commit order
``lvf_tb_parity``, ``lvf_tb_uop_parity``          a flipped line is not dropped and
                                                  refetched, or a parity count is wrong
``lvf_tb_prefetch``                               a line is read twice in flight, MSHRs are
                                                  taken out of order, or a prefetch leaves
                                                  12 cycles after it is disabled
``lvf_tb_counters``                               a counter leaves its exact count or bounds
``lvf_tb_uop``, ``lvf_tb_evict``                  too few ``UOP_HITS`` per pass, or a hot
                                                  line read after eviction
``lvf_tb_fetch_hold`` (``top_fetch_hold``)        a redirect target fetch is not taken in its
                                                  cycle, or too few targets are taken, cross
                                                  a line or are answered late
``lvf_tb_uop_key`` (``top_uop_fill_key``)         fewer PMP changes than its floor followed by
                                                  three line writes of the blocks' set in both
                                                  banks
``lvf_tb_ifu_redirect``                            no IFU redirect decided, one without a BPU
(``top_ifu_redirect_timing``, ``_cache_path``)    restart, or no target op at the port
================================================= ==========================================

The micro-op cache's tag word ``set`` holds way w from bit 64w, and data
word ``{set, way[1:0]}`` of bank ``way[2]`` holds op k from bit 135k, each
with parity in its first bit.

Local history
~~~~~~~~~~~~~

In the ``top_local_*`` tests, ``lvf_tb_local`` runs the unit testbench's
model beside ``lvf_local`` and compares ``full``, ``s1_ptr`` (outside
restart and override cycles), ``s3_taken`` and ``s3_meta``. Every restart
and packet must carry the start, snapshot and meta of a lookup of its block.
``top_local_slots`` (a branch moved from slot 1 to slot 0 after
``fence.i``) and ``top_local_pair_end`` (a restart with slot 0 empty and
slot 1 before the resolved offset) must each restart such a block once.

Measurements
------------

Throughput (``top_perf_cache_*``, ``top_perf_uop_*``) counts correct-path
ops from iteration 4 to 13 of the benchmark loop over its cycles, with
``commit_full``, and the micro-op tests also need 95% of the blocks from the
micro-op cache. Redirect latency (``top_latency_*``) counts from
``rd_valid`` to the first op at the target for every redirect after 3,000
committed instructions of a hot loop. An op at the target in the
``rd_valid`` cycle itself is not counted, because the back end drops it.
``top_latency_cache`` and ``_cache_cases`` run with ``CTRL.UOP_CACHE`` clear
and hold every redirect to 8 cycles.

``top_latency_uop`` runs with ``CTRL`` at its reset value and splits the
redirects in two. A micro-op hit is a ``uop_events.hit`` two or more cycles
before the first op, and it must come within 5 cycles. Every other redirect
is a micro-op miss served by the instruction cache, and it must come within
8 cycles. A miss counts only when no L2 read of a line of the target's
34-byte window was requested or in flight from the redirect to its first op.
The test reports how many misses were left out for such a read, and it fails
with fewer than 200 misses counted. Its program (``latency_misses``) adds an
indirect jump to one of the 16 starts of one 32-byte window to the cases
program, so that one micro-op set receives more blocks than its 8 ways hold.

``top_latency_cache_cases`` and ``top_latency_uop`` also fail a target case
(plain, fused, branch or jump first op, op k of line 0 or 1, s3 override in
cycle 4) that is never reached or over its limit. In ``top_latency_uop`` the
cases cover the micro-op hits.

Direction (``top_direction``, ``_patterns``, ``_delays``) must stay under 2%
of conditional branches after 20,000 committed instructions, and
``top_direction_local_off`` must reach 2%. Returns may not mispredict after
8,000 committed instructions (``top_ras_calls``, ``_fused``), nor at levels
9 to 40 after 1,500 (``top_ras_deep``, ``_r9``). Indirect jumps other than
returns may mispredict at most 10% after 3,000 committed instructions
(``top_ittage``), a figure for the requirements' "well below", or 5% after
6,000 (``top_ittage_long``), and the ``_off`` runs must reach 50%.
``top_pf_cold`` runs five passes after ``fence.i``. Passes 2 and 4 (on) must
take fewer cycles than 1 and 3 (off), and over 5% fewer cycles with
``dlv_ready`` high and no op. ``top_uop_evict`` needs 0.99 of the hot loop's
ops per cycle after eviction.

Tests
-----

========================================================= ==============================================
Tests                                                     Reach
========================================================= ==============================================
``top_straight``, ``_random_init``, ``_registers``        first fetch, plain and from random state,
                                                          register values, strobes, PSLVERR
``top_loops``, ``top_rvc_dense``                          mispredicts under stalls, ops spilled across
                                                          blocks (R3)
``top_rvc_forms``, ``_cache_path``                        every legal compressed encoding but the
                                                          control forms, which take single-bit
                                                          offsets, a walk of the reserved ones, each
                                                          trapping, second passes from the micro-op
                                                          cache (at least 3,000 hits), then with the
                                                          cache off
``top_calls``, ``_far_calls``, ``_indirect``              recursion past 32, jump tables, fused far and
                                                          tail calls (R5)
``top_random_1/2/3``, ``_far``, ``_*_cache_path``         random code under stalls, replays and errors,
                                                          the last with the micro-op cache off
``top_traps``                                             traps and privilege changes
``top_smc``, ``_fence_inflight``, ``_stale_target``       ``fence.i`` with fills in flight, stale FTB
                                                          entries after code stores
``top_paging``, ``_sv48``, ``_split_fault``               Sv39 and Sv48 pages of 4 KiB to 512 GiB,
                                                          second-half faults, non-canonical targets
``top_pmp``, ``_pmp_cache_path``, ``_access``             PMP after a privilege change (R7), DECERR
``top_asid``, ``_sfence_miss``, ``_walk_faults``          walks across ASID switches and ``sfence.vma``,
                                                          injected walk faults
``top_reset``, ``_reset_paging``                          reset, stale answers after it
``top_full_queue``, ``_oldest``, ``top_full_stall``       redirects into a full queue (R6, R13), with a
                                                          stalled back end
``top_collide``, ``_collide_tage``, ``_collide_calls``    redirects near IFU redirects and overrides
                                                          (R1, R2)
``top_review_s1`` to ``s5``, ``s4_ifu``                   review cases S1 to S5
``top_parity_*``                                          refetch after instruction cache flips
``top_ras_*``                                             wrong-path calls, repair, 40 levels, a full
                                                          stack (R9), ``CTRL.RAS`` in mid-run
``top_pf_*``                                              cold code, demand miss on a prefetched line,
                                                          MSHR reserve, reset, ``sfence.vma``, walk
                                                          faults, enable in mid-run
``top_perf_counters*``                                    every counter, freeze, clear, writes near 2^32
                                                          and 2^64, reset
``top_uop_paths``, ``_toggle``, ``_fusion``, ``_loops``   spill (R3), lost lines (R4), enable and fusion
                                                          changes (U1), loops
``top_uop_smc``, ``_sfence``, ``_pmp``, ``_fence_*``      invalidation (U5, R8, R12), ``fence.i``
                                                          between a fill's line writes and right
                                                          before a trained loop
``top_uop_reset``, ``_full_stall``, ``_collide``          reset, full queue (U6), a replay as U3 decides
``top_uop_evict``, ``_parity_*``                          eviction, a parity drop and refill
``top_pair_end``                                          stale block ends inside fused pairs, no pair
                                                          split
``top_pair_block_end``                                    a loop with two random branches whose FTB
                                                          entry drops its far call pair, at least 10
                                                          entries predicted not taken to the pair,
                                                          which must end before the next PC, and at
                                                          most 5 cut ends per 1,000 passes
``top_pair_split_end``                                    entries predicted not taken to the ``jalr``
                                                          of a fused pair, from a call evicted by a
                                                          branch ahead of it taken for the first time
                                                          and from stale entries after ``fence.i``, at
                                                          least 24 of each cut after the pair
``top_uop_fill_key``                                      two one-op blocks in set 25 with a shared
                                                          fill key, refilled after 30 or more PMP
                                                          changes, which ``a_uop_fill_key_unique``
                                                          checks
``top_fetch_hold``                                        redirect target fetches taken in their cycle
the other ``top_*`` tests                                 see Measurements and Local history
========================================================= ==============================================

Running under Verilator
-----------------------

``make vl-build`` builds the top-level testbench once (``--binary --timing
--assert``). ``make vl-smoke`` runs seven top-level tests (11
seeds, about 2 min at ``-j2``). A seed writes the result ``vl-NAME``, which
``dv/known_issues.txt`` also covers, and passes at ``$finish`` with no
``%Error`` or ``%Fatal`` line. ``@random-init`` becomes
``+verilator+rand+reset+2``. Note that Verilator 5.052 keeps the first of
two non-blocking writes to one variable in a time step from a process that
has waited, so testbench code writes a port at most once per time step.

Coverage
--------

``make coverage`` runs every seed of every simulation test under Verilator
5.052 with line and user coverage and writes ``build/coverage/report.txt``
and ``holes.txt``. It fails when a line or branch figure of a folder of
``rtl`` or of the block is under 90%, a cover point is never hit, an
unlisted run fails, or data is missing or unreadable.

``dv/coverage/exclusions.txt`` excludes, with reasons, ``rtl/chk``,
``rtl/macros`` and ``dv`` (not shipped), constant functions (run only by the
compiler), and the unreachable ``default`` arms of the MSHR and walk-slot
state machines. ``plru``, ``fifo`` and ``fifo_random_init`` do not run under
Verilator. The C reference of ``plru`` lacks an ``extern "C"`` guard, and
the FIFO harness writes twice in the time step a reset ends. Runs that fail
only under Verilator are in ``dv/coverage/known_issues.txt``.

The 82 cover points in ``dv/coverage`` include every redirect source and
pair, override kind, fused pair on each path and parity error, the fetch
request buffer's waits, fill, lookup hold and redirect kill, and every
compressed form delivered at the ports (Compressed forms). The figures of
this section come from ``make coverage`` on the RTL of this commit. Its 307
runs hit all 82 points, and only one of them failed, the listed known issue
``top_uop_fence_fill_late`` seed 1, whose coverage is counted.

========================== =================== ===================
Unit                       Lines               Branches
========================== =================== ===================
``rtl/bpu``                1,390/1,391, 99.9%  434/439, 98.9%
``rtl/ftq``                450/457, 98.5%      179/183, 97.8%
``rtl/commit``             236/236, 100%       58/61, 95.1%
``rtl/mem``                750/750, 100%       294/297, 99.0%
``rtl/ifu``                784/786, 99.7%      249/251, 99.2%
``rtl/uop``                433/435, 99.5%      138/140, 98.6%
``rtl/regs``               149/151, 98.7%      53/54, 98.1%
``rtl/common``, ``rtl/if`` 47/47, 100%         28/28, 100%
``rtl/top``                32/32, 100%         none
Block                      4,271/4,285, 99.7%  1,433/1,453, 98.6%
========================== =================== ===================

``top_pair_end`` reaches the check stage's end inside a fused pair
(``END_PAIR_HIT``). Among the lines still unreached are one of the check
stage's two false-hit arms, the saturation of ``PARITY_ERRORS``, a carry
of the micro-op unpack's target add and the FTQ send's forwarding of a
target written in the same cycle.

Compressed forms
~~~~~~~~~~~~~~~~

Line and branch coverage of the expander cannot show which compressed
instructions a test delivers, because an arm of its decode is reached by
any parcel that looks like that form. ``lvf_cover_top`` therefore counts
forms at the ports of ``lvf_top``. An op counts when its lane transfers
(``dlv_valid`` of the lane and ``dlv_ready``) with ``dlv_rvc`` set and
``dlv_exc_valid`` clear, and bits 15:0 of ``dlv_raw`` decode to the form.
The decode is the cover module's own, written from The RISC-V Instruction
Set Manual, Volume I ("C" Extension for Compressed Instructions), and
shares nothing with the expander or the model. A reserved encoding counts
for no form, and a HINT counts for the form it is encoded in (``c.li x0``
as ``c.li``). Ops on a wrong path count as well, because the model checks
the expansion of every delivered op. RV64 has no ``c.jal`` and no
single-precision compressed loads and stores, so 36 forms are counted.

=================== ==========================================================
Quadrant (bits 1:0) Cover points
=================== ==========================================================
0                   ``rvc_addi4spn``, ``rvc_fld``, ``rvc_lw``, ``rvc_ld``,
                    ``rvc_fsd``, ``rvc_sw``, ``rvc_sd``
1                   ``rvc_addi`` (``c.nop`` included), ``rvc_addiw``,
                    ``rvc_li``, ``rvc_addi16sp``, ``rvc_lui``, ``rvc_srli``,
                    ``rvc_srai``, ``rvc_andi``, ``rvc_sub``, ``rvc_xor``,
                    ``rvc_or``, ``rvc_and``, ``rvc_subw``, ``rvc_addw``,
                    ``rvc_j``, ``rvc_beqz``, ``rvc_bnez``
2                   ``rvc_slli``, ``rvc_fldsp``, ``rvc_lwsp``, ``rvc_ldsp``,
                    ``rvc_jr``, ``rvc_mv``, ``rvc_ebreak``, ``rvc_jalr``,
                    ``rvc_add``, ``rvc_fsdsp``, ``rvc_swsp``, ``rvc_sdsp``
=================== ==========================================================

Two more points count a transferred fused pair (``dlv_fusion`` non-zero)
whose first instruction is compressed (``rvc_fused_first``, ``dlv_rvc``) or
whose second is (``rvc_fused_second``, ``dlv_rvc2``). The second instruction
of a pair does not count towards the forms.

The coverage runs of ``top_rvc_forms`` (seed 1) and
``top_rvc_forms_cache_path`` (seed 2) each hit all 38 points on their own.
The coverage runs of ``top_rvc_dense``, ``top_random_1``, ``_2`` and ``_3``,
``top_calls`` and ``top_traps``, one seed each, deliver none of
``c.addi4spn``, ``c.fld``, ``c.fsd``, ``c.sw``, ``c.sd``, ``c.subw``,
``c.fldsp``, ``c.lwsp``, ``c.fsdsp`` and ``c.swsp``. You can repeat either
check by making the runs' result files under ``build/coverage/runs`` and
passing them to ``dv/coverage/coverage_report.py``.


Limits
------

* Restored histories and the speculative return stack are seen only
  through ops and predictions, and training packets only by start PC.
* Return checks stop at a reset in mid-run. Redirect coincidences are
  sought at random.
* The path after a jump predicted not taken is not checked.
* PMP regions are 4 KiB aligned, because the block checks PMP per line and
  QEMU per 4 bytes.
* ``axi_arprot`` bit 0 is not checked.
* No flip meets a fill or a kill, or hits a word twice.
* Counter high words stay 0. The instruction cache, ITLB, micro-op,
  prefetch and IFU redirect counters are checked against the bounds of the
  interface specification (Counter map), because their events are not seen
  at the ports. Micro-op hits are checked per window, not per block.
* The saturation of ``PARITY_ERRORS`` is not tested and no test can reach
  it, as the read-only register leaves reset at 0 and would need at least
  2^31 cycles of parity events.
* The access fault of a 32-bit instruction split at the end of memory is
  tested through PMP (``top_pmp``), not through an AXI error.
* ``plru``, ``fifo`` and ``fifo_random_init`` do not run under Verilator
  (Coverage), so ``make coverage`` leaves them out. The top-level tests
  reach both pieces.
* ``make vl-test`` matched ``make test`` only on the 60 top-level runs
  that precede the return stack, TAGE-SC and ITTAGE tests.
* In the pre-landing run of this release, ``.ci/run`` took 30 minutes at
  ``-j8`` on a shared machine, most of it in the coverage builds.

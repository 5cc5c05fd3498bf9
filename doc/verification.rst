Lavenham-FE verification
========================

The top-level testbench runs ``lvf_top`` against programs that the project
writes and builds, and checks every op at the ports against a reference model
written in C from the interface specification. The model reads the
committed-instruction trace of the same program from an instruction-set
simulator, so it knows the correct path at every point. Peer models stand in
for the back end, the L2 and the page walker, and add random latency,
backpressure, errors and resets.

Spike is not served by any package registry reachable here, so the trace
comes from QEMU (``qemu-system-riscv64`` from Debian's ``qemu-system-misc``),
the nearest served instruction-set simulator.

Running the tests
-----------------

You run every registered test with ``make test`` and one test with
``make test-NAME``. Each test builds its program and trace first, then
simulates one run per seed in ``build/tests/NAME/seedN``, where ``sim.log``
holds the model's and the testbench's messages. ``make test-model`` compares
the model's RVC expander with the GNU assembler over all 49,152 compressed
encodings.

You need ``gcc-riscv64-unknown-elf``, ``qemu-system-misc`` and Python 3 for
the programs, and the simulator named in ``tools/``. The top-level tests
also run under Verilator 5.052 (see "Running under Verilator"), and
``make coverage`` runs the simulation tests under it (see "Coverage").

Programs and traces
-------------------

Test programs live in ``dv/tests/cases``. They are bare-metal RV64GC
programs with a small start-up file (``crt.S``) and a linker script that
places code at 0x8000_0000 in 128 MiB of RAM, with fixed regions for far
code, page tables and a 2 MiB aligned region. A program ends by writing to
QEMU's test finisher at 0x10_0000 (0x5555 passes, 0x3333 fails), and the last
committed op of the trace is that store.

``build_case.py CASE OUT`` compiles a case, writes its listing, and runs
``make_trace.py``, which runs QEMU with one instruction per translation block
and turns its execution log into the trace. Three cases are written by
generators, which are committed with the project and run at build time:
``gen_bench.py`` writes the benchmark loop and ``gen_random.py`` writes random
programs of dense mixed-size code, fusible pairs, calls, far calls, forward
branches on a pseudo-random register and indirect jumps through tables.

The trace has one record a line, with hexadecimal fields:

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``C``
     - priv, satp, pmpcfg0, pmpcfg2, pmpaddr0 to pmpaddr15
     - Context in force from the next record on.
   * - ``I``
     - pc, bits
     - A retired instruction.
   * - ``X``
     - pc, bits, cause
     - An instruction that was fetched and then trapped.
   * - ``F``
     - pc, cause, second half
     - A fetch fault.
   * - ``S``
     - address, size, data
     - A store by the last ``I``, applied to memory when it commits.
   * - ``B``
     - fence.i, sfence, address valid, address, ASID valid, ASID
     - The last ``I`` needs a flush after it (context change).
   * - ``E``
     -
     - End of the program.

Instruction bits are taken per translation block, because two address spaces
can map one virtual address to different code and QEMU reuses a block without
logging it again. Privilege is followed through traps, ``mret`` and
``sret``, and checked against QEMU's memory index. Floating-point stores and
atomics are refused, because the memory image would not follow them.

Reference model
---------------

The model (``dv/model``) is called over DPI. It holds the memory image loaded
from the ELF file and updated by committed stores, its own RVC expander and
fusion detector written from the ISA manual and the interface specification,
and its own Sv39, Sv48 and PMP model. It checks the following on every test.

* Every delivered op has a consistent RVC flag, raw encoding and expansion,
  and a fused op has a legal pair of the stated kind inside one block and one
  page. An adjacent unfused pair in one block that the rules join is an
  error while ``CTRL.FUSION`` has stayed set.
* The first op after reset and after every redirect is at the target, with
  the full 64-bit target as its PC.
* On the correct path, each op is at the expected PC, and an op that follows
  a non-control-flow op is at the next sequential PC.
* After a branch, or a jump predicted taken, the next op delivered agrees with
  the final prediction read through the PC read ports.
* Exceptions equal the trace's, and the model's own walk and PMP agree with
  them. An exception that the trace lacks is accepted only where the L2 or
  walker model injected an error, and the back end then refetches.
* FTQ pointers move in order, offsets rise within an entry, no pointer and
  offset is delivered twice while live, and no op is delivered into an entry
  64 or more entries after the oldest uncommitted op.
* ``start_pc + 2 * offset`` equals the op's PC, taken to 50 bits and
  sign-extended, for every correct-path op whose entry is read. An op whose
  PC does not fit in 50 bits must be a fault at offset 0.
* No op follows a faulting op in the same entry.
* Committed ops equal the trace's PCs and instruction bits exactly, each once
  and in order, and the program runs to its end.
* Each committed return (a ``jalr`` that pops by the return stack's table
  of calls and returns) was predicted taken to the top of the call stack, as
  the trace gives it, whenever the return stack still holds that entry (the
  count described under "Return stack" is above 0). This holds after any
  wrong path, redirect or override, so it checks the repair of the
  speculative stack. It stops when ``CTRL.RAS`` is cleared. Once the bit is
  set again, it resumes with the ops delivered after the next back-end
  redirect, because every block after that redirect is predicted with the
  stack enabled. The prediction is read when the back end resolves the
  return and checked when the return commits, because a return can resolve
  before an older call that was not predicted, and that call's redirect then
  discards it.

The model also counts the resolutions after warm-up of each control-flow
instruction by PC and by kind (conditional branch, return, other ``jalr``,
``jal``), for the measurements.

Behavioral back end and peers
-----------------------------

The back end (``lvf_tb_backend``) takes bundles, keeps a reorder buffer, reads
each new entry's start PC through the PC read ports, and resolves every
correct-path control-flow op after a random delay by reading the entry's
final prediction, exactly as the interface allows (from the cycle after the
entry's first op transfers). It raises a mispredict when the direction or
target differs, a flush at a trapping op when it is oldest, and a flush of the
op after a context change (``fence.i``, ``sfence.vma``, ``satp`` and PMP
writes, ``mret``, ``sret``) with the full context of the trace on every
redirect. It commits up to eight ops a cycle in order. Ops transferred in the
cycle of a redirect are dropped. It also checks that valid lanes are
contiguous and that a bundle holds while ``dlv_ready`` is low.

The L2 model (``lvf_tb_axi``) checks every AXI read request, answers from the
memory image after a random latency with beats of different IDs interleaved,
answers outside RAM with DECERR and injects SLVERR at random. The walker model
(``lvf_tb_walker``) walks the tables in memory from the request's own root
when it takes the request, so a response can carry a stale translation, and
can inject faults and send responses for IDs with no walk outstanding. The
APB driver (``lvf_tb_apb``) checks that every access completes with no wait
state. The testbench checks that no port is active in reset, that requests
hold until accepted, that ``STATUS.INIT_DONE`` is 0 in the first cycle after
reset, that initialization ends within 2,048 cycles, and that no op comes
before it ends. A watchdog fails a run with no commit for 20,000 cycles.

Knobs
~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``stall_pct``, ``commit_stall_pct``, ``commit_width``
     - Random ``dlv_ready`` stalls, commit stalls and the largest commit
       width. Each cycle commits a random number of ops up to the width.
   * - ``commit_full``
     - Commit the full width every cycle, as a back end that never stalls
       does. The measurements use it.
   * - ``resolve_min``, ``resolve_max``
     - Cycles from delivery to the PC read that resolves a control-flow op.
   * - ``replay_permille``
     - Random flushes that refetch a correct-path op.
   * - ``full_queue_every``, ``full_queue_oldest``
     - Hold commit until 63 entries are live, redirect at the youngest (or
       oldest) op, then again at the first op after it, with 64 live.
   * - ``full_queue_at``
     - Start such an episode each time the op at the named symbol commits,
       instead of every ``full_queue_every`` commits.
   * - ``full_queue_quiet``
     - With 63 entries live, wait until no op has been delivered for this
       many cycles before the first redirect.
   * - ``full_queue_mid``
     - Make the first redirect at an op after the start of the youngest
       entry, at a different offset each episode, so that the block fetched
       after it starts at a PC that no predictor was trained on.
   * - ``full_queue_second``
     - 0 leaves out the second back-end redirect, so that the front end's
       own redirect is the second one.
   * - ``full_queue_stall``
     - Hold ``dlv_ready`` low from the cycle 63 entries are live, for this
       many cycles before the first redirect and as many after it.
   * - ``axi_latency_min``, ``axi_latency_max``, ``axi_arready_pct``, ``axi_error_permille``, ``axi_stale_after_reset``
     - L2 latency, backpressure, injected SLVERR, and answers to pre-reset
       reads sent after reset.
   * - ``axi_data_at_request``
     - Read the line from the memory image when the request is accepted,
       so that a store committed while the read is in flight does not reach
       its data.
   * - ``ptw_latency_min``, ``ptw_latency_max``, ``ptw_ready_pct``, ``ptw_fault_permille``, ``ptw_spurious_permille``, ``ptw_stale_after_reset``
     - The same for the walker, and responses to IDs with no walk.
   * - ``ctrl``, ``ctrl_toggle_permille``, ``ctrl_toggle_fusion``
     - ``CTRL`` at start and random ``CTRL`` writes while running.
   * - ``resets``, ``reset_after_ops``
     - Resets in mid-traffic, after the given number of commits.
   * - ``measure``, ``bench_min``, ``latency_limit``, ``mispredict_limit``, ``warmup_items``, ``latency_after_items``
     - Measurements and their targets.
   * - ``mispredict_min``
     - Fail a direction measurement below this rate instead of at or above
       ``mispredict_limit``.
   * - ``direction_labels``
     - Colon-separated label prefixes. The direction measurement prints
       every branch labelled ``PREFIX_1``, ``PREFIX_2`` and on instead of
       those of the direction program.
   * - ``return_limit``, ``indirect_max``, ``indirect_min``
     - Limits of the return and indirect-jump measurements, in percent.
   * - ``latency_uop_hits``, ``latency_cases``, ``latency_override``, ``latency_verbose``
     - Count only redirects whose target the micro-op cache served, report
       the latency per target case (see Measurements), the symbol of the
       block that s3 overrides, and one line per measured redirect.
   * - ``flush_after_delay_max``
     - Hold each flush after a context change for 0 to N cycles once it is
       due.
   * - ``redirect_again_permille``, ``redirect_again_min``, ``redirect_again_max``
     - After a redirect, with this chance, replay the oldest op a random
       number of cycles later, counted from the redirect cycle.
   * - ``reach``
     - The scenario that a directed test must reach (see below).
   * - ``parity_inject``, ``parity_count``, ``parity_interval``, ``parity_timeout``, ``parity_start_items``
     - Parity flips (``data``, ``tag``, ``data_parity`` or ``none``), how
       many, the cycles from a refill to the next flip, the cycles allowed
       for a refetch, and the trace items committed before the first flip
       (see below). They cannot be combined with ``resets`` or
       ``ctrl_toggle_permille``, because the counter reads share the APB.

A random start state of the block's registers is set with
``@random-init=lvf_top`` among a test's arguments.

Scenario monitor
~~~~~~~~~~~~~~~~

A directed test names its scenario with ``reach``. The monitor
(``lvf_tb_reach``) follows the ports, the predictions that the back end
reads and, through the model, the committed stores and the page tables. At
the end of the run it prints a line that begins with ``reached:`` and gives
the count of times the scenario was reached, and the run fails when that
count is zero. The full-queue scenarios are counted by the back end, which
derives the live entries from the pointers it has seen at the ports: the
youngest delivered pointer and the oldest pointer not yet committed.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Counted when
   * - ``stale_fall_through``
     - For each of the blocks ``cut12_block`` and ``cut17_block``, the op at
       ``_after`` commits at offset 0 of the entry after an entry that
       starts at the block, and a prediction of the block read since the
       last count was not taken with the stale next PC ``_stale_next``.
   * - ``spill_override``
     - A redirect goes to ``override_block``, its entry is read as predicted
       not taken, the next entry delivers its first op at
       ``override_after`` with offset 1, and that op commits. The count
       that must not be zero keeps only the redirects that came right after
       a taken pass of ``override_branch``.
   * - ``asid_walk``
     - A walk of ``window_va`` still waits for ``ptw_req_ready`` when a
       redirect brings a different ASID and root, and ops at
       ``window_va`` delivered under the ASID of that walk commit after its
       response, before any new walk of the page for that ASID.
   * - ``sfence_walk``
     - A walk of ``window_va`` is outstanding when an ``sfence.vma`` that
       covers its ASID and page arrives, the walker's answer then differs
       from the translation that the page tables gave at the
       ``sfence.vma``, and an op at ``window_va`` commits after that
       answer.
   * - ``noncanonical``
     - A fault op with cause 12 whose PC does not fit in 50 bits is
       delivered and the trap is taken at it. The PC
       0x0010_0000_0040_0000 must be among them.
   * - ``split_fault``
     - A second-half page fault at ``split_inst`` is delivered and the trap
       is taken at it, counted by the op's offset. Offsets 0 and 15 must
       both be reached.
   * - ``fence_inflight``
     - A ``fence.i`` redirect arrives while an AXI read is in flight whose
       line a store changed after the line's data was taken.
   * - ``full_second``
     - A second back-end redirect is issued with 64 entries live.
   * - ``full_ifu``
     - A ``jal`` is delivered in the 64th live entry after a first redirect
       at 63 live entries.
   * - ``full_stall``
     - A first redirect is issued with 63 entries live after ``dlv_ready``
       was held low for ``full_queue_stall`` cycles, and the target's op
       then waits at the held port in the 64th entry.
   * - ``ras_full``
     - ``full`` of the return stack rises while the back end holds commit
       in a full-queue episode (design review R9).
   * - ``ras_paths``
     - A call or return is delivered on a wrong path, and a mispredict
       redirect names a call.
   * - ``ras_return``
     - A mispredict redirect names a return.
   * - ``ras_fused``
     - Mispredict redirects name a fused ``auipc``/``jalr`` call at least 10
       times.

Return stack
~~~~~~~~~~~~

The return stack monitor (``lvf_tb_ras``) checks the requirements'
invariant that the committed return stack equals the architectural call
stack, in every top-level test. The model keeps the call stack ``S`` from the
committed trace by the return stack's table of calls and returns in the
branch prediction unit's document, and a count that each push raises to at
most 32 and each pop lowers to at least 0. The monitor reads the committed
stack through the observation names that document gives
(``commit_push``, ``commit_pop``, ``commit_push_addr``, ``commit_count_q``,
``commit_ptr_q`` and ``commit_stack_q`` of ``u_bpu.u_ras``). It matches each
committed push or pop with the next committed call or return of the trace,
in order and of the same kind, checks the pushed address, and in the next
cycle compares the count and every entry below it with ``S``. A push or pop
with no committed call or return left fails, and so does a call or return
of the trace that has not reached the stack 200 cycles after the end of the
program. A reset empties both sides. The monitor also counts the cycles and
episodes of ``full``.

Training
~~~~~~~~

The training monitor (``lvf_tb_train``) checks in every top-level test that
each committed block trains exactly once and in commit order. The back end
notes the start PC of each block from its first committed op (``pc - 2 *
offset``), and the monitor matches each cycle of ``u_bpu.u_tage_sc.train_valid``,
the observation that the branch prediction unit's document names, with the
oldest block not yet trained by its ``train_pc``. A packet with no block
waiting fails, and so does a block not trained 200 cycles after the end of
the program, except the block of the last committed op. A run that stops
early on another error skips this end check, as the return stack monitor
does. That block's entry
can hold ops after the program's end, which never commit, so it never
completes.

Local history
~~~~~~~~~~~~~

The ``top_local_*`` tests add ``lvf_tb_local``, bound to ``lvf_local``. In
every cycle it gives the unit's inputs to the local history model of the
unit testbench (``dv/tage/lvf_local_ref.c``) and compares ``full``,
``s1_ptr`` (outside restart and s3-override cycles), ``s3_taken`` and
``s3_meta`` with it. The model also fails a block in s2 or an s3 override
in a restart cycle or the cycle after it. Each block in s2 is keyed by its start and the
``s1_ptr`` of the cycle before, which is its snapshot. Every restart must
carry the start and snapshot of a block that was looked up, and every packet
the start, snapshot and ``s3_meta`` of one lookup of its block, so a snapshot
or meta that the FTQ or the commit unit corrupts is caught. It does not check
which lookup a restart names, nor that the BPU forms its s3 prediction from
``s3_taken``. These tests need a design with ``lvf_local``.

You build the top-level testbench for a design without the return stack
with ``make TOP_NO_RAS=1 ...``, which defines ``LVF_TB_NO_RAS``, and for one
without TAGE-SC with ``TOP_NO_TAGE=1`` (``LVF_TB_NO_TAGE``). The monitors
and checks that need the unit are then left out, and each run prints that
they were not made. Without them, every top-level test of such a design
fails to build, because the observation names do not exist.

Parity errors
~~~~~~~~~~~~~

The parity monitor (``lvf_tb_parity``) flips single bits in the instruction
cache's arrays: in the simulation models of the data and tag macros, and in
the data parity flops of ``lvf_icache``. It writes them through hierarchical
references, and the design itself is not changed. The flips aim at the lines
of the program ranges ``parity_hot`` and ``parity_partner`` (each up to its
``_end`` symbol), and start once ``parity_start_items`` trace items have
committed, when every target line is resident. For each flip the monitor
finds the one way whose tag and data equal the memory image, flips one bit,
and waits until the line has been read again from the L2 and filled before
it makes the next flip. Data flips alternate between the two data banks, and
every third tag target is the tag's parity bit.

A parity run fails unless all of the following hold.

* The flipped line is read again from the L2 within ``parity_timeout``
  cycles, the flipped word was read by a lookup before that, and no other
  fill rewrote it first.
* Every op delivered from the target lines, on any path, carries the bits of
  the memory image.
* ``PARITY_ERRORS``, read over APB after each refill and at the end, equals
  the number of flips refetched so far. With ``parity_inject=none`` it must
  read 0.
* All flips were made, at least one flipped word was read as line 1 of a
  window, a data run flipped a word in data bank 1 and delivered ops over a
  flipped byte, and a tag run flipped a parity bit.

The count is exact because the memory side's specification (Parity) makes
one event per corrupted way, in the lookup that first invalidates it. A way
that a fill rewrites first makes none, and the monitor fails such a flip
anyway, so every refetched flip counts exactly once.

Prefetcher and performance counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The prefetch monitor (``lvf_tb_prefetch``) and the counter checker
(``lvf_tb_counters``) work from the ports alone. Their tests fail on a build
that lacks the unit. ``make test TOP_ABSENT="pf perf"`` passes
``+pf_absent=1`` and ``+perf_absent=1``, which skip the checks of the named
units and print that they were skipped. With ``pf`` or ``uop`` in
``TOP_ABSENT`` and the counters present, the counters of the memory-side or
micro-op cache events must read 0 instead.

The prefetch monitor checks these properties:

* In bare and machine mode, no line is read on AXI while a read of the same
  line is in flight, unless a ``fence.i`` came after the first read. This is
  the single read that a demand miss and a prefetch of one line must share.
* A demand miss takes the lowest-numbered free MSHR and a prefetch the
  highest, and the MSHR number is the AXI ID. With ``axi_arready_pct=100`` a
  read reaches the AR channel within 10 cycles of its allocation, so a read
  whose AR transfers while a lower ID has been quiet for 20 cycles (no AR and
  no last beat) was made by a prefetch. When such a read's AR transfers, at
  most one other read may be in flight, because a prefetch leaves two MSHRs
  free after every allocation of its cycle.
* No such read transfers more than 12 cycles after a ``CTRL`` write that
  cleared ``PREFETCH``, because the prefetcher makes no MSHR request from the
  next cycle on.
* Injected faults on prefetch walks (``ptw_prefetch_fault_permille``) are
  not reported to the model, so a fault that reaches an op fails the run.

The back end can hold ``dlv_ready`` low for ``pf_hold_cycles`` every
``pf_hold_every`` cycles. ``pf_reach`` names the scenario that must be
reached:

.. list-table::
   :header-rows: 1

   * - Scenario
     - Counted when
   * - ``sfence_walk``
     - A prefetch walk (ID 1) of ``window_va`` is in flight when an
       ``sfence.vma`` of its ASID arrives, the answer then differs from the
       page tables at the ``sfence.vma``, and an op at ``window_va`` commits
       after that answer.
   * - ``walk_fault``
     - A prefetch walk of ``fault_va``, which is unmapped, is answered with a
       fault.
   * - ``toggle``
     - Prefetch reads are made, and reads are made with ``CTRL.PREFETCH``
       cleared for more than 12 cycles.
   * - ``injected_fault``
     - The walker injected a fault on a prefetch walk.
   * - ``race``
     - The front end delivered every op before a line read by a prefetch,
       then had nothing to deliver, with ``dlv_ready`` high, until that
       read's last beat came at least four cycles later.
   * - ``reserve``
     - A prefetch read transfers after a cycle with all four reads in flight.
   * - ``reset``
     - A reset arrives with a prefetch read or a prefetch walk in flight.

``top_pf_cold`` runs ``pf_cold`` five times, each pass after a ``fence.i``:
a jump chain of 128 blocks in separate lines, then 8 KiB of straight-line
code. Pass 0 trains the predictors, and ``pf_passes_on`` switches the
prefetcher per pass, with a ``CTRL`` write while the program spins between
passes. A pass runs from the commit of ``cold_start`` to the commit of
``cold_end``. The test prints cycles, ops per cycle and the cycles with
``dlv_ready`` high and no op for passes 1 and 3 (off) and 2 and 4 (on). It
fails unless the passes with the prefetcher on take fewer cycles and have more
than 5% fewer such empty cycles. Passes of one setting differ by under 1%,
from the random resolve delays, so an idle prefetcher cannot pass.

The counter checker keeps every counter's count from the ports, cycle by
cycle, with the timing, ``FREEZE`` and ``CLEAR`` rules of the interface
specification, and snoops the APB writes of ``PERF_CTRL`` and ``CTRL``. Every
``perf_interval`` cycles or so it does one of these: reads a counter (low
word, a random gap, sometimes the high word of another counter, then the high
word), freezes and reads every counter, clears and reads in the second cycle
after the clear, freezes and checks that nothing moves, reads unmapped and
unaligned addresses, writes a high word between the two halves of a read,
presets ``CYCLES`` and an exact event counter just below 2^32 or 2^64 while
counting, saves and restores every counter under ``FREEZE``, or resets the
block (``perf_resets``). ``perf_presets_first`` makes every other step a
counter write. ``CYCLES``, ``OPS_DELIVERED``, ``BACKEND_STALL_CYCLES``,
``EMPTY_CYCLES``, ``MISPREDICTS``, ``FLUSHES`` and ``WALKS`` must equal the
count exactly, and the counters that the specification gives as 0 must read
0. A counter write adds an offset that the checker keeps for each counter,
from the strobed bytes and the value at the end of the cycle before the
write, and every check then applies to the value less that offset. A counter
that has only bounds is written only while frozen and after a read, when its
value is known, and a frozen counter must read exactly what it last read or
was written. The others are checked against the specification's bounds, the bounds
between counters in frozen snapshots taken with no freeze since the last
reset or clear. After a clear, the checker allows 64 blocks for the lower
bound of ``BLOCKS_PREDICTED`` and the upper bound of the IFU redirect
counters, and two for the overrides, because the FTQ can hold 64 blocks that
were predicted before the clear. The ITLB, micro-op cache and prefetch
counters must stand still between two reads when translation, the micro-op
cache or the prefetcher was off throughout, with 4, 8 and 0 cycles allowed
after the last cycle it was on. ``prefetch_toggle`` gives the percentage of
these steps that first flip ``CTRL.PREFETCH``. In a run whose APB is shared
with resets or ``CTRL`` writes, only the final snapshot is taken, and a run
with parity flips takes none, because the parity monitor reads
``PARITY_ERRORS`` at times of its own.

.. list-table::
   :header-rows: 1

   * - Test
     - Program and conditions
     - Aimed at
   * - ``top_pf_cold``
     - ``pf_cold``, L2 latency 40, back end never stalls
     - cold-code cycles with the prefetcher off and on
   * - ``top_pf_sfence``
     - ``pf_sfence``: the fetch waits for a demand walk of a bridge page
       while the prefetcher walks the window twelve blocks further on, and a
       store remaps the window before an ``sfence.vma`` by ASID, walker
       latency 300 to 500
     - ``sfence.vma`` by ASID during a prefetch miss, answer after it
   * - ``top_pf_walk_fault``, ``top_pf_walk_fault_paging``
     - ``pf_walk_fault``: a trained ``jal`` into an unmapped page behind a
       bridge page that misses, with half the prefetch walks answered with an
       injected fault, and ``paging`` with every prefetch walk answered with
       an injected fault
     - prefetch walks that fault
   * - ``top_pf_race``, ``top_pf_reserve``
     - ``pf_cold`` with L2 latency 120 to 200, and delivery held for up to
       300 cycles in 3,000 in the reserve test
     - demand misses on lines whose prefetch is in flight, the MSHR reserve
       with every MSHR busy
   * - ``top_pf_reset``
     - ``pf_cold`` with four resets and stale L2 answers
     - reset with prefetches in flight
   * - ``top_pf_toggle``
     - ``random_1`` with ``CTRL.PREFETCH`` flipped at random
     - the enable in mid-run, no prefetch read and ``PREFETCHES`` standing
       still while it is off
   * - ``top_perf_counters``, ``top_perf_counters_paging``,
       ``top_perf_counters_prefetch_off``
     - ``random_2`` with stalls and replays, ``paging``, and ``straight`` with
       the prefetcher off
     - every counter, reset values, access types, freeze, clear, reads that
       meet an increment, unmapped addresses, counter writes
   * - ``top_perf_counters_presets``
     - ``random_3``, with every other checker step a counter write: presets
       just below 2^32 and 2^64 while counting, and a save and restore of
       every counter under ``FREEZE``, both with byte strobes now and then
     - the written value plus the pending increment, the carry into the
       high word and the wrap, seen on ``CYCLES`` and on an event counter,
       and a restored counter that reads back exactly
   * - ``top_perf_counters_reset``
     - ``random_1`` with two resets made by the checker
     - counters after a reset in mid-traffic

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Program and conditions
     - Aimed at
   * - ``top_straight``, ``top_random_init``
     - straight-line code, plain and from a random start state
     - first fetch after initialization, sequential delivery
   * - ``top_registers``
     - straight-line code
     - register values, byte strobes, PSLVERR on unmapped and read-only
       accesses
   * - ``top_loops``
     - loops, periodic branches, stalls on delivery and commit
     - mispredicts, backpressure
   * - ``top_rvc_dense``
     - compressed code with 32-bit ops across block boundaries, random
       ``CTRL`` writes
     - spill bit across paths (R3)
   * - ``top_calls``, ``top_far_calls``, ``top_indirect``
     - C recursion deeper than 32, jump tables, function pointers, far calls
       and tail calls through ``auipc`` and ``jalr``, indirect jumps
     - returns, indirect targets, fused far calls (R5)
   * - ``top_random_1`` to ``top_random_3``, ``top_random_far``
     - random programs under stalls, replays, L2 errors and backpressure
     - broad random stimulus
   * - ``top_traps``
     - ecall, ebreak, illegal instructions, privilege changes, ``mret``
     - trap flushes, context changes
   * - ``top_smc``
     - stores that rewrite code, ``fence.i``, long L2 latency
     - fence.i with fills in flight, stale FTB fall-through after a rewrite
   * - ``top_paging``, ``top_sv48``
     - Sv39 and Sv48, 4 KiB to 512 GiB pages, user alias
     - split instruction whose second half faults, page faults, walker
       access fault, non-canonical targets
   * - ``top_pmp``, ``top_pmp_cache_path``
     - PMP denies a region after it was cached, micro-op cache on and off
     - PMP after a privilege change (R7), second-half PMP fault
   * - ``top_access``
     - jumps outside memory and non-canonical targets in machine mode
     - DECERR, cause 1 with the full target as PC
   * - ``top_asid``
     - two address spaces, ASID switches, sfence by ASID and by address, long
       walks
     - walk across an ASID switch, sfence.vma during a miss
   * - ``top_walk_faults``
     - injected walker faults
     - refetch after a fault the walker made up
   * - ``top_reset``, ``top_reset_paging``
     - resets in mid-traffic, stale L2 and walker answers after reset
     - reset alone, first access after reset
   * - ``top_full_queue``, ``top_full_queue_oldest``
     - held commit until the queue is full
     - redirect into a full queue (R6), second redirect with 64 live
       entries, restore at the oldest entry (R13)
   * - ``top_collide``
     - random program, resolution within two cycles, replays
     - back-end redirects close to IFU redirects and overrides (R1, R2)
   * - ``top_review_s1``
     - two blocks trained to a stale fall-through (three branches giving
       fall-through 12, and a jump turned into a branch giving 17), then
       rewritten by stores and ``fence.i``
     - stale FTB fall-through that cuts an op or skips a parcel (S1)
   * - ``top_review_s2``
     - ``mret`` to a block whose branch at parcel 6 is taken one pass in
       four and whose last op spills, micro-BTB disabled
     - sequential override of the first block after a redirect (S2)
   * - ``top_review_s3``
     - two address spaces mapping one page to different code, the page
       fetched ahead of each ``satp`` switch, slow walker, flush after the
       switch held up to 30 cycles
     - walk in flight across an ASID switch (S3)
   * - ``top_review_s4``
     - straight code with commit held from a fixed PC until the queue is
       full
     - second back-end redirect with 64 entries live (S4)
   * - ``top_review_s4_ifu``
     - chains of ``jal`` blocks, first redirect inside the youngest block
     - unpredicted ``jal`` in the reserve entry with 64 entries live (S4)
   * - ``top_review_s5``
     - ``jalr`` and ``mret`` to 0x0010_0000_0040_0000 and other targets
       beyond 50 bits in Sv39 user mode, 0x40_0000 mapped and executable
     - non-canonical target delivered with its full PC (S5)
   * - ``top_split_fault``
     - a 32-bit instruction at the end of a mapped page followed by an
       unmapped page in RAM, reached at offsets 15, 3 and 0 of its block
     - second-half page fault
   * - ``top_fence_inflight``
     - a store into a line that the front end reads ahead, then
       ``fence.i``, with the L2 taking data when the read is accepted
     - ``fence.i`` after self-modifying stores with fills in flight
   * - ``top_full_stall``
     - the ``top_review_s4`` program with delivery held around the first
       redirect
     - full queue with a stalled back end when a redirect arrives
   * - ``top_sfence_miss``
     - a page remapped by a store that commits while a walk of it, started
       ahead of the store, is in flight, then ``sfence.vma`` by ASID
     - ``sfence.vma`` by ASID during a miss
   * - ``top_stale_target``
     - a ``jal`` and a taken branch trained into the FTB, their targets
       rewritten by stores and ``fence.i``, the code run again, and an
       unpredicted ``jal`` ahead of a trained one
     - the check stage's IFU redirect to the new target of a stale FTB
       entry
   * - ``top_parity_data``, ``top_parity_tag``, ``top_parity_data_parity``
     - a hot loop over five lines and a routine one cache way above it, 14
       flips in the data, tag or data parity arrays, micro-op cache
       disabled, with delivery stalls or L2 backpressure
     - invalidation and refetch after a parity error, ``PARITY_ERRORS``
   * - ``top_parity_clean``
     - the same program without flips
     - ``PARITY_ERRORS`` stays 0
   * - ``top_perf_cache_*``, ``top_perf_uop_*``
     - benchmark loop at 0x8010_0000, across an 8 KiB boundary, and at
       0x8010_2A40
     - throughput (R10). ``top_perf_uop_*`` also count the blocks of the
       window that entered the check stage from the micro-op cache (its hit
       events) and from the cache path, and fail below 95% from the micro-op
       cache
   * - ``top_latency_cache``
     - hot loop with a branch on a pseudo-random bit
     - redirect latency on the cache path (R11)
   * - ``top_latency_uop``, ``top_latency_cache_cases``
     - ``latency_cases``: random branches to targets of every case below,
       micro-op cache on and off
     - redirect latency per target case (R11). ``top_latency_uop`` counts
       only the micro-op hits and prints how many redirects it left out
   * - ``top_random_*_cache_path``
     - the random programs with the micro-op cache disabled
     - the cache path alone under the random tests' traffic
   * - ``top_direction``
     - one periodic branch for each period from 1 to 16 and three globally
       correlated ones, each labelled
     - direction accuracy, overall and per pattern class
   * - ``top_direction_patterns``
     - sixteen periodic branches of periods 2 to 16 (two of period 16)
       whose patterns are not loop exits, such as TTNTN, three globally
       correlated branches and an inner loop of 2 to 4 passes with a branch
       on its count, each labelled
     - direction accuracy on periodic patterns other than loop exits
   * - ``top_direction_delays``
     - the direction program with resolution 1 to 40 cycles after delivery
       and replays
     - direction accuracy with many instances of each branch in flight and
       repair after every replay
   * - ``top_direction_local_off``
     - the direction program with ``CTRL.LOCAL`` clear
     - the rate without the local history, which must be 2% or more
   * - ``top_local_direction``, ``top_local_patterns``
     - the two direction programs with resolution delays and replays, and
       the local history monitor
     - the local history unit in place, restarts and packets against its
       lookups
   * - ``top_local_random``, ``top_local_full_queue``
     - a random program with stalls, replays and random ``CTRL`` writes, and
       held commit until the queue is full, with the monitor
     - the same under enable changes and with 64 entries live
   * - ``top_collide_tage``, ``top_collide_calls``
     - the direction program and a random program with calls, resolution
       within two cycles, replays, TAGE-SC on
     - back-end redirects close to IFU redirects and s3 overrides, every
       block committed once
   * - ``top_ras_calls``
     - a chain of 22 ``jal`` calls with random branches whose paths call
       different leaves, calls and returns through ``x5``, fused
       ``auipc``/``jalr`` calls, ``c.jalr`` and ``c.jr``, an indirect call
       on a random value, coroutine swaps
     - return misprediction rate, wrong-path calls, mispredict at a call
   * - ``top_ras_fused``
     - the ``top_ras_calls`` program with ``CTRL.ITTAGE`` clear, so that the
       fused call to a function 16 MiB away is mispredicted at every pass
     - mispredict at a fused ``auipc``/``jalr`` call, repair of its push
   * - ``top_ras_deep``
     - a chain of 40 distinct functions, recursion 48 deep, a return from
       four frames down straight to a saved point, replays
     - returns past 32 calls, mispredict at a return
   * - ``top_ras_r9``
     - the ``top_ras_deep`` program with commit held from the start of each
       chain
     - full speculative stack with commit stalled (R9)
   * - ``top_ras_ctrl``
     - the ``top_ras_calls`` program with random ``CTRL`` writes
     - ``CTRL.RAS`` and the other enables changed in mid-run
   * - ``top_ittage``, ``top_ittage_off``
     - a switch jump and a virtual call whose four targets, each in its own
       region more than 8 MiB from the others, follow the two branches
       before them, with ``CTRL.ITTAGE`` set and clear
     - indirect target mispredictions with and without ITTAGE
   * - ``top_ittage_long``, ``top_ittage_long_off``
     - one ``jr`` whose four targets follow two random branches with ten
       taken branches between them and the jump, so the outcomes sit at
       history bits 10 and 11, past the 4 bits of ITTAGE table 2 and within
       the 21 of table 3, with ``CTRL.ITTAGE`` set and clear
     - targets that only the longest ITTAGE table can learn

A testbench flips micro-op cache parity through the macro models, as for the
instruction cache. The tag array of ``u_ifu.u_uop_cache`` is
``u_tags.gen_macros.gen_row[0].gen_column[c].gen_32x46.u_macro`` (12
columns), and word ``set`` holds the 64-bit tag entry of way ``w`` in word
bits ``64w`` to ``64w+63``, with bit ``i`` of the word in column ``i / 46``.
The parity bit is bit 0 of the entry. The data banks are
``g_data_bank[b].u_data.gen_macros.gen_row[0].gen_column[c].gen_128x64.u_macro``
(17 columns), ``b`` is way bit 2, word ``{set, way[1:0]}`` holds the line, and
op ``k`` takes line bits ``135k`` to ``135k+134``, with its parity bit at
``135k``. ``u_state.valid_q[8 * set + way]`` tells whether a way holds a valid
line.

Measurements
~~~~~~~~~~~~

Each measuring test prints its figure against the requirement and fails when
it misses it. Throughput counts the correct-path ops delivered from the first
op of iteration 4 to the last op of iteration 13 of the benchmark loop,
divided by the cycles in that window, with ``dlv_ready`` always high. Redirect
latency counts from the cycle in which ``rd_valid`` is high to the first cycle
in which the op at the target is valid, for every redirect after 3,000
committed instructions of a hot loop.

A redirect counts as a micro-op hit when the first ``uop_events.hit`` after
its cycle comes two or more cycles before the target's op. A later block can
hit only once the target block has entered F5, and from there the target's op
reaches the port in the next cycle, so such a hit never comes early enough.
With ``latency_cases`` the testbench also sorts each counted redirect into
the cases below and prints the count, the largest latency and the spread of
each. A case that was never reached fails the test, and so does a case above
the limit. The first op is classified from the memory image by the model,
and its op index by decoding the image from the start of the target's 32-byte
window, with a fused pair as one op. A redirect target always starts its own
micro-op entry at op 0, so "line" and "op of a line" name the target's place
in the entry that its window would fill from its first parcel.

.. list-table::
   :header-rows: 1

   * - Case
     - Counted when
   * - first op plain, fused pair, branch or jump
     - the instruction at the target, and for a fused pair the one after it
       in the same window, by the fusion rules of the interface
       specification
   * - s3 override in the release cycle
     - the target is ``override_block``, and the final prediction read for
       its entry is not taken. These redirects count for this case alone.
   * - target in line 1
     - op index 8 to 15, first op not fused
   * - target at op k of a line
     - op index modulo 8 is k, first op not fused

``override_block`` holds one branch, which is taken on at least 7 of every 8
passes, so its bimodal counter never drops below 2. The program makes that
branch not taken exactly when the random branch before it fell through into
the block, with 9 always-taken branches before the random one, so TAGE's
8-bit history tells the cases apart. A final not-taken prediction is
therefore TAGE-SC's s3 override of the bimodal direction, made in cycle 4,
which is the release cycle. The only other redirect target that holds a
conditional branch is ``branch_first``, whose branch is always taken, so
TAGE-SC and the bimodal counter agree on it and no other target sees an s3
override.

Direction accuracy counts mispredicted
conditional branches after 20,000 committed instructions, and
``top_direction`` also prints the rate of each labelled branch of the
program (periods 1 to 16 and the three correlated branches). Its verdict is on
the overall figure. ``top_direction_patterns`` and ``top_direction_delays``
have the same bound, and ``top_direction_patterns`` prints its branches
``pattern_1`` to ``pattern_16``, ``correlated_1`` to ``correlated_3`` and
``nested_1`` (the inner loop's branch back) and ``nested_2``.
``top_direction_local_off`` fails below 2%, which shows that the local
history is what meets the figure.

``top_ras_calls`` and ``top_ras_fused`` fail when any return after 8,000
committed instructions is mispredicted. ``top_ras_deep`` and ``top_ras_r9`` fail when a return of
levels 9 to 40 of the 40-call chain is mispredicted after 1,500 committed
instructions, and print the returns of levels 1 to 8, which the stack no
longer holds. ``top_ittage`` counts the jumps other than returns after 3,000
committed instructions and fails above 10% mispredicted. ``top_ittage_off``
fails below 50%, which shows that the FTB alone cannot reach these targets,
so the two runs together show what ITTAGE gains. The requirements ask for a
rate well below the FTB's and give no figure, and 10% is this plan's reading
of it.

``top_ittage_long`` counts the jumps other than returns after 6,000
committed instructions and fails above 5% mispredicted. It measured 0.00%
(0 of 602 jumps), and ``top_ittage_long_off``, which fails below 50%,
measured 75.58% with ``CTRL.ITTAGE`` clear. The bound leaves room for a
slower warm-up and is far below the 69.77% that mutant M039 gives, which
hides the longest table's provider.

Micro-op cache tests
~~~~~~~~~~~~~~~~~~~~

The directed ``top_uop_*`` tests set up the cases of the micro-op cache's
review rows, and the model checks every op against the trace as in every
other test. What they add is evidence that the micro-op cache served the
code they aim at. The monitor ``lvf_tb_uop`` reads the low words of
``UOP_LOOKUPS`` and ``UOP_HITS`` over APB. When the op at the program symbol
``uop_begin`` commits, it opens a window and reads both counters, and it
closes the window at the next commit of the op at ``uop_end``. A window
counts the hits whose events fall between its two reads, so fetch running
ahead of commit moves some hits into the neighbouring window. The monitor
also flips ``CTRL.UOP_CACHE`` and ``CTRL.FUSION`` itself, because every APB
access of a run must come from one process at a time.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``uop_window_min``, ``uop_window_warmup``, ``uop_windows_min``
     - Hits that every window after the first ``uop_window_warmup`` must
       reach, and how many such windows must close.
   * - ``uop_hits_min``
     - Hits since the last reset, read at the end of the run.
   * - ``uop_toggle_cycles``
     - Flip ``CTRL.UOP_CACHE`` every N to 2N cycles. ``UOP_LOOKUPS`` must
       not move while the enable is 0, read from the fourth cycle after the
       write that cleared it to the cycle before the write that sets it.
   * - ``uop_fusion_cycles``
     - Flip ``CTRL.FUSION`` every N to 2N cycles.
   * - ``uop_parity``, ``uop_parity_flips``, ``uop_parity_set``, ``uop_parity_timeout``
     - Parity flips (``data`` or ``tag``), how many must drop a line, the
       set of the hot block, and the cycles allowed for each drop.
   * - ``uop_absent``
     - Skip these checks, for a build without the micro-op cache.
   * - ``evict_measure``, ``evict_skip``, ``evict_ratio_min``
     - Measure the hot loop of ``uop_evict`` per pass, the warm-up passes
       left out, and the least ratio of its ops per cycle after eviction to
       those without. The default of 0.99 is this plan's reading of
       "unchanged".
   * - ``uop_fill_reach``, ``uop_fill_verbose``
     - Count the ``fence.i`` redirects that meet a fill between its line
       writes, and print each ``fence.i``.

The parity monitor ``lvf_tb_uop_parity`` writes the micro-op cache's tag
and data macro models at the instance paths and bit positions that the
micro-op cache's part of this document gives, and reads its valid flops to
find the hot block's ways. It flips one bit, waits until the line is dropped,
and makes the flip again if a fill rewrote the word first. Every flip that
dropped a line must count exactly once, and with a rewritten flip the count
may also include it. It is bound into the testbench from its own file list,
``dv/top/tb_uop_parity.f``, so only ``top_uop_parity_*`` depend on those
paths. With ``+uop_absent`` in ``LVF_UOP_ARGS`` the list is left out.

The eviction monitor (``lvf_tb_evict``) follows the correct-path ops of
the program symbols ``hot_0`` to ``hot_3`` (one 32-byte window each). A pass
runs from the first such op to the first correct-path op outside them, and
counts as evicted when an op of ``evict_chain`` came since the last pass. Ops
per cycle of a pass are its ops divided by the cycles from its first op to
its last. Every AXI read of a line that holds a hot block after the warm-up
passes fails the test, and the test also fails when no other line was read
then. With the prefetcher off every read is a demand miss.

The fill monitor (``lvf_tb_uop_fill``) reads the valid flops of the sets of
``fill_block_0`` and ``fill_block_1``, at the path given above, and counts a
``fence.i`` redirect when exactly one way of such a set became valid by a
write in the cycle before the redirect and none in the cycle before that.
Line 1 of that fill was then due in the redirect cycle, which blocks it. It
is bound into the testbench from ``dv/top/tb_uop_fill.f`` like the parity
monitor.

The tests fail on a build without the micro-op cache and its counters,
because the counter reads answer with PSLVERR. ``make test-NAME
LVF_UOP_ARGS=+uop_absent=1`` runs them there as plain trace checks.

.. list-table::
   :header-rows: 1

   * - Test
     - Program and conditions
     - Aimed at
   * - ``top_uop_paths``
     - compressed windows of 15 and 16 ops whose 32-bit adds start at
       parcel 15, a branch in a two-line window whose direction changes
       from pass to pass, two-line windows with fusible pairs, and 12
       blocks in sets 0 and 1 with their first two windows, walked in one
       pass of four
     - spill bit across paths (R3), direction change between fill and
       hit, two-line blocks that lose lines (R4), blocks alternating
       between hit and miss, fused pairs served from lines
   * - ``top_uop_toggle``
     - the same program with the enable flipped every 120 to 240 cycles
     - path switches at spilling boundaries (R3), the enable in mid-run
   * - ``top_uop_fusion``
     - the same program with ``CTRL.FUSION`` flipped every 60 to 120
       cycles, a branch over one op on a random bit at the end of the
       fused block's line 0 window, resolution within 3 cycles and replays
     - fusion changed between fills of a two-line block, back-end flushes
       while its fill is written (review U1)
   * - ``top_uop_smc``
     - a routine made hot, rewritten in line 0 and in line 1 of a
       two-line block, then ``fence.i``, and rewrites right after a call
     - ``fence.i`` after self-modifying stores while the old lines are hot
       (review U5)
   * - ``top_uop_loops``
     - loops of 1 to 8 blocks, each run 40 times after a ``fence.i``, with
       a back end that never stalls
     - hits in loops of 1 to 8 blocks.
       It also passes on the design before the fix of the refill miss loop,
       which ``top_uop_smc`` seed 5 and ``top_uop_pmp`` reached there.
   * - ``top_uop_reset``
     - the same program with three resets in mid-traffic. The memory image
       is restored at reset, so a line kept across it holds other code.
     - reset in mid-traffic, the first fetches after it
   * - ``top_uop_sfence``
     - one window address mapped to other code in ASIDs 1 and 2, a global
       page beside it, 12 remaps of the hot window each followed by
       ``sfence.vma`` by ASID and an immediate fetch, and a hot megapage
       that loses X, cleared by an address in another of its 4 KiB pages,
       with and without the ASID, then a remap cleared by an
       ``sfence.vma`` with neither
     - R12, and R8 with the page fault of the trace
   * - ``top_uop_pmp``
     - a routine made hot in supervisor mode, then PMP denies its region
       from machine mode with no ``sfence.vma``, and ``mret`` goes back to
       a call of it
     - lines cleared by a redirect that changes ``rd_pmpcfg`` or
       ``rd_pmpaddr``, with the access fault of the trace
   * - ``top_uop_parity_data``, ``top_uop_parity_tag``
     - a hot two-line block alone in set 31, 10 flips of the parity bit of
       its op 0 or of its tag entry, one at a time
     - a parity error drops the lines, the block is served by the cache
       path and refilled, and ``UOP_PARITY_ERRORS`` and ``PARITY_ERRORS``
       rise by one per dropped line
   * - ``top_uop_full_stall``
     - the ``top_full_stall`` program and knobs. After its first pass the
       program fits in the micro-op cache, so the redirect targets are hot.
     - redirect into a full queue with a stalled back end (review U6)
   * - ``top_uop_evict``
     - a loop of four blocks in four instruction cache sets and one
       micro-op set, 12 passes of 40 iterations, and before every odd pass
       a chain of 24 blocks that the micro-op cache never fills (each at
       offset 0xFE0 of a page), six in each hot set. Prefetcher off.
     - the two fetch paths kept apart: the loop's ops per cycle after
       eviction at least 0.99 of those without, and no AXI read of a hot
       line after the two warm-up passes
   * - ``top_uop_fence_fill``, ``top_uop_fence_fill_late``
     - two ``fence.i`` per iteration, each followed by a two-line block
       that the other one cleared, one or three windows after it, with the
       flush held 0 to 3 cycles
     - ``fence.i`` between the two line writes of a fill, counted as
       described below
   * - ``top_uop_collide``
     - ``latency_cases`` with the NLP and micro-BTB off, resolution within
       2 cycles, and a replay of the oldest op 2 to 6 cycles after 30% of
       the redirects
     - a back-end redirect in the cycle in which U3 decides a hot target,
       near IFU redirects and FTB overrides. It fails unless some replay
       comes in cycle 3 after a redirect to a target that hit at its last
       measured redirect.

These tests do not cover the following.

* The parity tests run a loop of 11 blocks, so that a lookup reads a flip
  before a refill of the hot block can write the word again. No test aims a
  flip at a lookup that meets a fill of the same way, or flips two bits of
  one word, which parity cannot detect.
* The counters give hits per window, not per block. That a given block
  hit, that a two-line block lost only its line 1 (a partial hit), that
  a flush fell between the two line writes of a fill, or that a fill was
  written in the cycle of a ``fence.i`` is sought by the stimulus and not
  observed.
* The windows' bounds are one hit per iteration of the hot loop, which
  shows that the cache served the loop, not that it served every block.
* The fill monitor sees only a ``fence.i`` that blocks the second line
  write. One that blocks the first write leaves no trace in the valid flops
  and is not counted.
* ``top_uop_collide`` does not see the IFU redirects or FTB overrides, which
  no port or named observation point shows. The NLP and micro-BTB are off
  there so that every taken block is an s2 override, but whether one fell in
  the cycle of a replay is not known. That U3 held a found block in cycle 3
  is inferred from the target's last measured redirect, because the replay
  removes the hit event.
* The monitor's APB reads cannot be combined with ``ctrl_toggle_permille``,
  ``parity_inject`` or windows across resets, so ``top_uop_reset`` only
  counts the hits after its last reset. In the parity tests the reach
  monitor reads only at the end, after the parity monitor's last read.

Running under Verilator
-----------------------

The top-level testbench, the reference model and the checkers also run under
Verilator 5.052, which also measures coverage (see Coverage). One build
serves every top-level test. ``make vl-build`` verilates the flattened file
lists of the top-level tests with ``--binary --timing --assert`` into
``build/verilator/top``, and the targets below rebuild it only when a source
of the last build has changed.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make vl-test-NAME``
     - every seed of the registered top-level test NAME
   * - ``make vl-smoke``
     - ``top_straight``, ``top_registers``, ``top_loops``, ``top_random_1``,
       ``top_smc``, ``top_paging`` and ``top_reset``, 11 seeds in all
   * - ``make vl-test``
     - every registered top-level test

Each seed runs in ``build/verilator/tests/NAME/seedN``, where ``sim.log``
holds its messages, and writes a result line in the same form as the
simulator's tests, under the name ``vl-NAME``. The entries of
``dv/known_issues.txt`` hold for that name too. A run passes when it reaches
``$finish`` and its log has no ``%Error`` or ``%Fatal`` line. The error
limit is raised, so a run goes on past its first ``$error`` as it does in
the simulator.

The seed is passed as ``+verilator+seed+N``. Verilator draws other random
numbers than the simulator, so one seed gives other cycle counts in the two,
and only the verdicts compare. Verilator cannot start a single module from
random values, so ``@random-init`` becomes ``+verilator+rand+reset+2``, which
starts every variable without an initial value from a random value, the
testbench's included. ``VL_JOBS`` (2 unless you set it) gives the threads of
Verilator and the jobs of its C++ build. The build turns off Verilator's lint
warnings, because ``make lint`` checks the design, and ``MULTIDRIVEN``,
because the parity monitor writes the cache arrays.

Note that Verilator 5.052 keeps the first of two non-blocking writes to one
variable in one time step when they come from a process that has waited on
an event or a delay, where the standard makes the last one win. Testbench
code must write a port at most once per time step from such a process. The
APB driver writes its ports from a process of its own for this reason. The
peer models drive their ports with non-blocking writes from clocked
processes, reset included, so a design register never races with them. Only
their values at time 0, before the first clock edge, are set with blocking
writes in ``initial`` blocks, because a non-blocking write there would make
Verilator keep that first write over the clocked ones.

``make vl-test`` and ``make test`` gave the same verdict for each of the 60
top-level runs registered before the return stack, TAGE-SC and ITTAGE tests, with ``top_latency_uop`` and ``top_direction`` failing as
known issues in both. The table gives the time of ``make vl-smoke`` from an
empty build folder, with the programs built in the same call, on an 8-core
machine that other jobs were loading. The build takes most of it, and each
run takes 1 to 3 s.

.. list-table::
   :header-rows: 1

   * - Cores
     - Verilator build
     - ``make vl-smoke``
   * - 2 (``taskset``, ``make -j2 VL_JOBS=2``)
     - 109 s
     - 2 min 4 s
   * - 3 (``taskset``, ``make -j3 VL_JOBS=3``)
     - 82 s
     - 1 min 32 s

Coverage
--------

``make coverage`` measures line and branch coverage of the shipped RTL and
counts the cover points of the test plan. It builds every testbench of
``make test`` once more under Verilator 5.052 with ``--coverage-line`` and
``--coverage-user``, runs every seed of every simulation test of
``make test`` in ``build/coverage/runs/NAME/seedN``, and merges the
``coverage.dat`` files of the runs with ``verilator_coverage``.
``dv/coverage/coverage_report.py`` then writes ``build/coverage/report.txt``
with the figures, the count of each cover point and the runs and exclusions
that the figures stand on. ``build/coverage/holes.txt`` lists every line and
branch that no run reached, and ``build/coverage/annotate`` holds the
annotated sources. ``COV_JOBS`` (4 unless you set it) gives the threads of
each Verilator build.

The shipped RTL is the files of ``rtl/lvf_top.f``. A line is counted when a
Verilator line or branch point lies on it, and it is reached when one of
those points ran. The branches are Verilator's branch points: each arm of an
``if``, ``else if``, ``else`` or ``case``, and each side of a ``?:``. An
``if`` without an ``else`` has no point for the path that skips it. Each
figure is given for each folder of ``rtl`` (the interfaces of ``rtl/if`` count
with ``rtl/common``, whose list holds them) and for the block, and each must
reach 90%.

The target fails when a figure is under 90%, when a cover point is never hit
or is missing from the data, when a run fails that neither
``dv/known_issues.txt`` nor ``dv/coverage/known_issues.txt`` lists, when a run that passed wrote no coverage data, and when a
line of the data or of the exclusion file cannot be read. The runs of known
issues count toward the figures when they wrote coverage data.

Exclusions
~~~~~~~~~~

Every exclusion is an entry of ``dv/coverage/exclusions.txt`` with its
reason, and the report repeats them. ``dv/coverage/coverage.vlt`` also turns
off the points of the first three rows in the build.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - Checkers (``rtl/chk``)
     - bound for verification, not shipped
   * - Macro simulation models (``rtl/macros``)
     - stand in for the RAM macros, which synthesis keeps as black boxes
   * - Testbenches, models and cover modules (``dv``)
     - not the design
   * - Constant functions of ``lvf_plru``, ``lvf_sram_1rw`` and
       ``lvf_sram_1r1w``
     - they only set localparams, so they run in the compiler and never in a
       simulation
   * - ``default`` arms of the MSHR and walk-slot state machines
     - the state registers are reset and only take the listed states, so the
       arm for the unused encodings is never reached
   * - Tests ``plru``, ``fifo`` and ``fifo_random_init``
     - they do not run under Verilator 5.052. The C reference of ``plru``
       has no ``extern "C"`` guard, so its DPI functions do not link, and
       the FIFO harness writes its requests twice in the time step in which
       a reset ends, where Verilator keeps the first write. The top-level
       tests reach ``lvf_plru`` and ``lvf_fifo``.

Runs that fail under Verilator alone are listed with their reasons in
``dv/coverage/known_issues.txt``, which the target reads beside
``dv/known_issues.txt``.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in modules of
``dv/coverage`` that are bound to the units, so they observe the RTL through
its own signals and change none of it. A build reads the cover modules of
the units in its file lists. Verilator counts them in the coverage data, and
the report lists each one with its count and fails on any that is missing or
never hit.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Bound to
     - Hit when
   * - ``redirect_backend``, ``redirect_ifu``, ``override_s3``,
       ``override_s2``
     - ``lvf_ftq_control``
     - each redirect source wins
   * - ``pair_backend_ifu``, ``pair_backend_s3``, ``pair_backend_s2``,
       ``pair_ifu_s3``, ``pair_ifu_s2``, ``pair_s3_s2``
     - ``lvf_ftq_control``
     - two sources ask in one cycle (a live back-end redirect, an IFU
       redirect of a sent entry, or an override of a live entry)
   * - ``s2_override_ftb``, ``s2_override_return``,
       ``s2_override_to_taken``, ``s2_override_to_not_taken``
     - ``lvf_bpu``
     - s2 overrides by the FTB or the return stack, and to a taken or a
       not-taken end
   * - ``s3_override_direction``, ``s3_override_return``,
       ``s3_override_ittage``, ``s3_override_to_taken``,
       ``s3_override_to_not_taken``
     - ``lvf_bpu``
     - s3 overrides by TAGE-SC, the return stack or ITTAGE, and to a taken or
       a not-taken end
   * - ``fuse_lui_addi_cache``, ``fuse_auipc_jalr_cache``,
       ``fuse_slli_srli_cache``, and the same with ``_uop``
     - ``lvf_ifu``
     - a fused pair of each kind is written to the instruction buffer from the
       cache path and from the micro-op path
   * - ``split_page_fault``
     - ``lvf_ifu``
     - a 32-bit instruction across a page is written with a page fault on its
       second half
   * - ``icache_tag_parity``, ``icache_data_parity``
     - ``lvf_fetch_mem``
     - a tag or data parity error in an F2 lookup
   * - ``uop_tag_parity``, ``uop_data_parity``
     - ``lvf_uop_cache``
     - a tag or data parity error in a U3 decision
   * - ``mshr_all_busy``
     - ``lvf_fetch_mem``
     - every MSHR busy
   * - ``fence_i``, ``fence_i_fill_in_flight``
     - ``lvf_fetch_mem``
     - a ``fence.i`` redirect, alone and with a fill in flight. The
       programs rewrite their code before each ``fence.i``, which the
       RTL does not see.
   * - ``sfence_asid_prefetch_walk``
     - ``lvf_fetch_mem``
     - ``sfence.vma`` with an ASID while the prefetch walk slot is busy
   * - ``full_queue_stalled_redirect``
     - ``lvf_top``
     - a back-end redirect while the FTQ holds 63 or 64 entries and
       ``dlv_ready`` is low
   * - ``reset_with_fills``, ``reset_with_walks``, ``reset_with_prefetch``,
       ``reset_with_queue``, ``reset_with_ibuf``
     - ``lvf_top``
     - ``rst_n`` falls with an MSHR busy, a demand walk, prefetch work, FTQ
       entries or ops in the instruction buffer

Results
~~~~~~~

The table gives the figures of ``make coverage`` at this commit, over 236 runs of the
154 tests of ``make test`` that run under Verilator. 233 passed, and the
three that failed are known issues, two of which wrote coverage data. All
40 cover points were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines reached
     - Branches reached
   * - ``rtl/bpu``
     - 950 of 951, 99.9%
     - 317 of 320, 99.1%
   * - ``rtl/ftq``
     - 394 of 406, 97.0%
     - 142 of 148, 95.9%
   * - ``rtl/commit``
     - 229 of 229, 100%
     - 56 of 59, 94.9%
   * - ``rtl/mem``
     - 710 of 710, 100%
     - 274 of 277, 98.9%
   * - ``rtl/ifu``
     - 765 of 768, 99.6%
     - 238 of 240, 99.2%
   * - ``rtl/uop``
     - 395 of 397, 99.5%
     - 123 of 125, 98.4%
   * - ``rtl/regs``
     - 115 of 117, 98.3%
     - 39 of 40, 97.5%
   * - ``rtl/common`` and ``rtl/if``
     - 47 of 47, 100%
     - 28 of 28, 100%
   * - ``rtl/top``
     - 32 of 32, 100%
     - no branch points
   * - Block
     - 3,637 of 3,657, 99.5%
     - 1,217 of 1,237, 98.4%

The 20 lines and 20 branches that no run reached are listed in
``build/coverage/holes.txt``. Twelve of the lines are in ``lvf_ftq_control``:
an override that moves the IFU, prefetch or writeback pointer back in a cycle
in which that pointer does not advance. A real BPU never gives this case,
because s2 and s3 override only the blocks enqueued one and two cycles
earlier. ``ftq_older_override`` drives it, and was added after these
figures were taken. Its two seeds alone, run by the coverage target's rules
for that test, reach all twelve lines and their six branches. The others are
the saturation of ``PARITY_ERRORS``, which needs 2^32 errors, a micro-op
branch target that carries forward into the upper PC bits, the
``END_FALSE_HIT`` case of the check stage, and one line each of the BPU's s1
valid bit and the IFU's pending request. No test aims at them yet, and none
is excluded.

From an empty ``build/coverage`` folder, with the test programs already
built, ``make -j3 COV_JOBS=2 coverage`` took 32 min 44 s on the 8-core
machine while other jobs held its load average at 40 to 50. The two
top-level builds took 26 min of it, and the runs about 7 min. The target has
not been timed at ``-j8`` or on an idle machine.

Limits
------

The following are not checked, or are checked only in part.

* The restored histories are internal, so no test compares them with an
  architectural model. ``top_full_queue_oldest`` exercises them and checks
  only the ops at the ports. The speculative return stack is checked only
  through the return predictions that the back end reads.
* Training packets are matched with committed blocks by their start PC
  and order only. Their branch slots and directions are not compared with
  the trace.
* After ``CTRL.RAS`` is set again, return predictions are compared only from
  the next back-end redirect on, so the blocks predicted between the write
  and that redirect are not checked. A reset in mid-run does not resume the
  comparison.
* Coincidences of back-end redirects with IFU redirects and overrides are
  sought by random timing in ``top_collide``, ``top_collide_tage`` and
  ``top_collide_calls``. Their occurrence is not observed at the ports, and
  the cover points of ``make coverage`` count it over all runs together.
* A jump predicted not taken ends the block, and the interface does not say
  which op follows it, so the path after it is not checked.
* PMP regions in the programs are aligned to 4 KiB, because the block checks
  PMP per 64-byte line and QEMU per 4 bytes.
* ``axi_arprot`` bit 0 is not compared with the privilege of the fetch.
* The column "Aimed at" above names what a test's stimulus is meant to
  reach. The cover points of ``make coverage`` are counted over all runs
  together, not per test, and only the tests with a ``reach`` scenario
  count what they reached alone, as far as the scenario table says.
* Whether a predictor held an entry is not seen at the ports. The count of
  ``top_review_s2`` relies on the next-line predictor guessing taken after a
  taken pass while the bimodal counter stays below 2, and the count of
  ``top_review_s4_ifu`` relies on the refetched block starting at a PC that
  no committed block started at, so that no predictor was trained on it.
* The walk that ``top_sfence_miss`` cuts is a demand walk on the predicted
  path. ``top_pf_sfence`` cuts a prefetch walk.
* A run does not count as a pass unless the program reaches its end, so a
  test whose trace did not build fails when the model cannot load it.
* The parity runs flip bits at random points of a hot loop. No test aims a
  flip at a lookup in the cycle of a fill to the same way, at a lookup that a
  kill removes in F2, or at two flips in one word, which parity cannot
  detect. ``PARITY_ERRORS`` is checked against bounds, not an exact count.
* The parity monitor writes arrays that the macro models and ``lvf_icache``
  write in their own processes, so the simulator warns in every top-level
  build that these arrays have a second writer.
* The high words of the performance counters stay 0 in every run, because
  2^32 events take far longer than a test. The high-word buffer is checked
  with high halves of 0 only, so a read whose halves come from two different
  cycles is not detected.
* ``ICACHE_PARITY_ERRORS`` and ``UOP_PARITY_ERRORS`` are checked against 0
  in runs without flips, and never against ``PARITY_ERRORS`` or the flips.
* The events of the memory side and the micro-op cache are not seen at the
  ports, so their counters are checked against the specification's bounds,
  and against 0 or their last value where their source was off.
* The s3 override case of ``top_latency_uop`` relies on the bimodal
  counter of ``override_block``'s branch staying taken, as the program
  arranges, and on the FTB holding the block's entry. Neither is seen at
  the ports.
* A read that leaves within 10 cycles after a ``fence.i``, or that waited at
  the AR channel since one, may belong to an MSHR that the ``fence.i``
  marked, so a second read of its line is not called a duplicate.
* Prefetch reads are recognized only where a lower AXI ID was quiet for 20
  cycles, so the MSHR reserve is checked at those reads alone, and a race is
  counted only where the front end visibly waited for a prefetched line.

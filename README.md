# Lavenham-FE

Lavenham-FE is a decoupled RV64GC instruction front end in SystemVerilog. A
branch prediction unit writes fetch blocks into a 64-entry fetch target queue
(FTQ). The IFU fetches them through the ITLB and a 64 KiB instruction cache,
predecodes, expands and fuses them, checks them against the prediction, and an
instruction buffer delivers up to eight ops per cycle to the back end. Commits
retire FTQ entries, and the commit unit trains the predictors once per block.

```
            redirect        commit x8       PC read x4
               |                |               ^
               v                v               |
  +---------+  enqueue  +--------------------------------+  head   +----------+
  |   BPU   |---------->|              FTQ               |-------->|  commit  |
  | s0..s3  |<----------|  64 entries, sub-queues,       |         |  update  |
  | NLP     |  restart  |  pointers, redirect handling   |         +----------+
  | uBTB    |           +--------------------------------+              |
  | FTB     |               | fetch requests      ^ writeback,          |
  | bimodal |               v                     | IFU redirect        |
  | history |           +--------------------------------+              |
  +---------+           |  IFU  F0..F5                   |              |
       ^                |  predecode, RVC, fusion, check |              |
       |                +--------------------------------+              |
       |                    |       ^                |                  |
       |                    v       |                v                  |
       |                +----------------+    +-------------+           |
       |                | ITLB  PMP      |    |  IBuffer    |--> delivery x8
       |                | I-cache 64 KiB |    |  48 entries |           |
       |                | 4 MSHRs  AXI   |    +-------------+           |
       |                +----------------+                              |
       |                   |          |                                 |
       |              page walker   AXI4 read (L2)                      |
       +----------------------------------------------------------------+
                                training
```

## What is built

The block runs end to end at the top level: it predicts, fetches, delivers
and commits real programs, with every port of its final interface.

| Unit | Content |
|---|---|
| BPU | s0 to s3, one block per cycle, 128-entry next-line predictor with 8 MiB region state, 32-entry micro-BTB, 2,048-entry 4-way FTB in SRAM with write buffers, bimodal base, 512-bit global history, path history and folded histories with a snapshot per FTQ entry and one-cycle restore |
| FTQ | 64 entries, fetch-target, snapshot, predecode, predictor-entry and meta sub-queues, commit, hit, sent and resolution state, five pointers with the reserve entry, back-end and IFU redirects with overrides, fused-jump mapping, four PC read ports |
| Commit and update | one block per cycle, FTB entry build and update, one training packet per block |
| Memory side | 48-entry ITLB (Sv39, Sv48, ASIDs, global pages, four page sizes, two demand ports and a prefetch port, walker port with root PPN), 16-entry PMP, 64 KiB 4-way VIPT cache in two banks with parity, four MSHRs, 256-bit AXI4 read master, fetch-directed prefetcher |
| IFU | F0 to F5, 17-parcel predecode with the spill bit kept per FTQ entry, RVC expansion, lui/addi, auipc/jalr and slli/srli fusion, check stage with IFU redirects |
| IBuffer | 48 entries, 16 in and 8 out per cycle, registered delivery stage with bypass |
| Registers | APB slave with ID, version, enables, status and a parity error counter; C header in `include/lvf_regs.h` |

The micro-op cache, TAGE-SC, ITTAGE, the return stack and the performance
counters other than the parity error counter are not built yet.
The known issues below list them.

## Measured results

The targets are the requirements'. Each figure comes from the make target
named beside it, on the RTL of this commit.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ops per cycle, benchmark loop, micro-op cache disabled | at least 5.0 | 8.00 at three placements | `make test-top_perf_cache_aligned`, `test-top_perf_cache_cross8k`, `test-top_perf_cache_shifted` |
| Ops per cycle, benchmark loop, micro-op cache enabled | at least 7.2 | 8.00, but served by the cache path, because the micro-op cache is not built | `make test-top_perf_uop_aligned`, `test-top_perf_uop_cross8k` |
| Back-end redirect to first op, cache hit | at most 8 cycles | at most 6, mean 5.57 | `make test-top_latency_cache` |
| Back-end redirect to first op, micro-op hit | at most 5 cycles | not met: 6, from the cache path | `make test-top_latency_uop` |
| Direction mispredictions after warm-up | under 2% | not met: 30.4% with the bimodal base alone | `make test-top_direction` |
| BPU blocks per cycle, benchmark loop | 1.0 (plan) | 1.00 contiguous, 1.00 scattered over 64 KiB, 0.965 over 1 MiB, 1.00 in two pieces 512 KiB apart | `make test-bpu_bench_aligned` and the other `bpu_bench_*` |

Synthesis of the whole block at full size meets 333 MHz at the ASAP7 slow
corner by 9 ps before layout (`make synth`), and every unit meets it alone
(`make synth-UNIT`). The tables are in `doc/synthesis.rst`. Place and route
has not been run.

The FTQ's pointer order, no reuse of an entry before commit and
exactly-once commit are proved unbounded at eight entries (`make formal`,
`doc/formal.rst`). Of the 30 rows of the mutant table, 27 are killed by
their tests, one is proved equivalent and two are waived with reasons
(`make mutants`, `doc/mutants.rst`).

## Running

You need the machine's simulator, synthesis tool, Verilator 5.052, slang and
Verible, plus `gcc-riscv64-unknown-elf` and `qemu-system-misc` from Debian.
`.ci/run` installs the Debian packages and runs the test command:

```
make -k -j$(nproc) lint test elab mutants-ci vl-smoke formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped file list |
| `make test` | every registered test, with a summary line `N passed, N failed` |
| `make test-NAME` | one test, all its seeds (`make list-tests` lists them) |
| `make elab` | the synthesis tool's check for latches, loops and bad drivers |
| `make mutants`, `make mutants-ci` | the mutant table (`doc/mutants.rst`) |
| `make formal` | the FTQ proofs at eight entries (`doc/formal.rst`) |
| `make vl-smoke`, `make vl-test-NAME` | top-level tests under Verilator (`doc/verification.rst`) |
| `make synth`, `make synth-UNIT` | synthesis and timing at the slow corner |

The test programs are built from `dv/tests/cases` with the RISC-V cross
compiler, and their committed-instruction traces come from
`qemu-system-riscv64`. The requirements name Spike for the trace, but Spike
is not served by the package registries this project can use, so QEMU, the
nearest served instruction-set simulator, takes its place.

Which tool runs each step, and their versions, is in `tools/README.rst`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers, reset and the outcome where requests meet |
| `doc/microarchitecture.rst` | how the units work together |
| `doc/bpu.rst`, `doc/ftq.rst`, `doc/commit.rst`, `doc/memory.rst`, `doc/ifu.rst`, `doc/memories.rst` | the units |
| `doc/design_review.rst` | review cases, fixes and the tests that cover them |
| `doc/verification.rst`, `doc/verification_units.rst`, `doc/verification_bpu.rst` | testbenches, models and test plan |
| `doc/formal.rst`, `doc/mutants.rst` | proofs and the mutant table |
| `doc/synthesis.rst` | constraints and synthesis results |

## Known issues

Features not built yet:

- The micro-op cache. `top_latency_uop` fails (6 cycles against 5), and the
  `top_perf_uop_*` tests measure the cache path.
- TAGE-SC and ITTAGE. `top_direction` fails (30.4% against under 2%), and an
  indirect jump whose target lies outside the FTB's 8 MiB target region
  mispredicts every time.
- The return stack. Returns are predicted from the FTB's last target, an
  unpredicted return ends its block without an IFU redirect, and the committed
  return stack is not checked against the call stack.
- The performance counters, other than the parity error counter.
- The `coverage` target, and place and route (`make pnr`) with the
  equivalence check of the routed netlist. The top-level tests run under
  Verilator (`make vl-test`), which is the step that coverage needs.
- Formal proofs of progress within a bound, and of completion by op, are not
  written (`doc/formal.rst`, What is not proved).

Misses and weaknesses:

- The next-line predictor keeps its targets in 8 MiB regions, where the
  plan has 8 KiB regions, so far `jal` targets stay out of the micro-BTB
  (`doc/design_review.rst`, R10). A block whose target lies more than one
  8 MiB region away is still allocated to the micro-BTB, which stores its
  target in the same form and so can only mispredict it. This costs a
  micro-BTB entry, never correctness.
- Prefetches may hold only two of the four MSHRs, so on their own they keep
  at most two lines in flight, and the tag probe runs only in cycles in which
  the demand path leaves the tag arrays idle. Prefetches of blocks that an
  IFU redirect or an override removes still read their lines
  (Memory side, Prefetcher).
- The scattered benchmark placements close their loop with a `bne` farther
  away than a conditional branch reaches, so `bpu_bench_scatter1m` includes
  an IFU redirect per iteration that a real program would not have.
- The whole block's synthesis margin is 9 ps, on the uBTB touch path, and
  the slack of that path ranged from -6 ps to 120 ps between runs that
  differed only in the fetch memory's RTL, so a run of unchanged BPU RTL can
  miss the clock (Synthesis, Known issues).
- `PARITY_ERRORS` is checked against bounds, not an exact count, because a
  lookup that was already in flight when the first one found the error counts
  it again (`top_parity_*`, `doc/verification.rst`).
- An FTB fill is dropped when more than 16 writes of its bank happen between
  the block's lookup and its training, so cold code with a stalled back end
  can take more than one pass to reach the FTB, and an update can still
  overwrite another one in flight for the same entry (`doc/bpu.rst`,
  Repeated misses). This costs prediction accuracy, never correctness.
- The FTQ moves `ifu_wb_ptr` back if the IFU writes back the oldest entry a
  second time while every entry is written back. The IFU never does this, the
  proof assumes it does not, and the simulation checker asserts it.
- The behavioural back end drives its outputs with blocking writes while
  reset is asserted, which races with design registers that have no reset at
  those edges. No verdict has been seen to depend on it.
- The access-fault form of a 32-bit instruction split at the end of memory
  is covered through PMP (`top_pmp`), not through an AXI error.

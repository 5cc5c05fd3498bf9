# Lavenham-FE

Lavenham-FE is a decoupled RV64GC instruction front end in SystemVerilog. A
three-level overriding branch prediction unit writes fetch blocks into a
64-entry fetch target queue (FTQ). The IFU fetches them through the ITLB and a
64 KiB instruction cache, or takes their expanded ops from a 2,048-op micro-op
cache, checks them against the prediction, and an instruction buffer delivers
up to eight ops per cycle to the back end. Commits retire FTQ entries, and the
commit unit trains the predictors once per block. This is release 1.0, and
the `VERSION` register reads 0x00010000, as `include/lvf_regs.h` gives.

```
            redirect        commit x8       PC read x4
               |                |               ^
               v                v               |
  +---------+  enqueue  +--------------------------------+  head   +----------+
  |   BPU   |---------->|              FTQ               |-------->|  commit  |
  | s0..s3  |<----------|  64 entries, sub-queues,       |         |  update  |
  | NLP     |  restart  |  pointers, redirect handling   |         +----------+
  | uBTB    |           +--------------------------------+              |
  | FTB     |          fetch |    | prefetch   ^ writeback,             |
  | TAGE-SC |                v    v            | IFU redirect           |
  | ITTAGE  |    +--------------------+   +------------------------+    |
  | RAS     |    | micro-op cache     |   |  IFU  F0..F5           |    |
  | history |    | 2,048 ops, U0..U3  |-->|  predecode, RVC,       |    |
  +---------+    +--------------------+   |  fusion, merge, check  |    |
       ^                                  +------------------------+    |
       |                                     |      ^          |        |
       |                                     v      |          v        |
       |                         +------------------+  +-------------+  |
       |                         | ITLB  PMP        |  |  IBuffer    |--> delivery x8
       |                         | I-cache 64 KiB   |  |  48 entries |  |
       |                         | 4 MSHRs  AXI     |  +-------------+  |
       |                         | prefetcher       |                   |
       |                         +------------------+                   |
       |                            |          |                        |
       |                       page walker   AXI4 read (L2)             |
       +----------------------------------------------------------------+
                                training
```

## What is built

Every unit runs at the top level: the block predicts, fetches, delivers and
commits real programs, with every port of its final interface.

| Unit | Content |
|---|---|
| BPU | s0 to s3, one block per cycle, 128-entry next-line predictor with 8 MiB region state, 32-entry micro-BTB, 2,048-entry 4-way FTB in SRAM with write buffers, bimodal base, TAGE-SC at s3 (four tagged tables of 1,024 two-slot rows with histories of 8 to 144 bits and useful counters in the table RAMs, aged by a walk through idle write ports, a four-table statistical corrector with an adaptive threshold), a local history predictor beside it (32 branches with 16-outcome histories, repaired in one cycle from the FTQ snapshot), ITTAGE with three tagged tables of full targets, 32-entry return stack with a committed part and a speculative linked-list part, 512-bit global history, path history and folded histories with a snapshot per FTQ entry and one-cycle restore |
| FTQ | 64 entries, fetch-target, snapshot, predecode, predictor-entry and meta sub-queues, commit, hit, sent and resolution state, five pointers with the reserve entry, back-end and IFU redirects with overrides, fused-jump mapping, four PC read ports |
| Commit and update | one block per cycle, FTB entry build and update, one training packet per block for every predictor and the committed return stack |
| Memory side | 48-entry ITLB (Sv39, Sv48, ASIDs, global pages, four page sizes, two demand ports and a prefetch port, walker port with root PPN), 16-entry PMP, 64 KiB 4-way VIPT cache in two banks with parity, four MSHRs, 256-bit AXI4 read master, fetch-directed prefetcher that reads both lines of a block that crosses one |
| IFU | F0 to F5, a two-entry fetch request buffer that keeps the memory side's ready off the FTQ's, 17-parcel predecode with the spill bit kept per FTQ entry, RVC expansion, lui/addi, auipc/jalr and slli/srli fusion, merge of the two fetch paths in FTQ order, check stage with IFU redirects (missed returns to the return stack's top included) |
| Micro-op cache | 2,048 ops in 32 sets of 8 ways and 8-op lines, tags and ops in SRAM (data in two banks), valid, G and ASID bits in flops, pseudo-LRU, fill from the cache path, a hit's first op at the port 5 cycles after a redirect in every case (fused pairs treated as one op at block ends), a lookup verdict that parks an instruction cache miss until the micro-op cache decides, so a hit never starts or waits on a miss, `fence.i`, `sfence.vma` and PMP invalidation, tag and data parity |
| IBuffer | 48 entries, 16 in and 8 out per cycle, registered delivery stage with bypass |
| Registers | APB slave with ID, version, enables, status, a parity error counter and 25 writable 64-bit performance counters with a consistent two-word read, freeze and clear; C header in `include/lvf_regs.h` |

## Measured results

The targets are the requirements'. Each figure comes from the make target
named beside it, on the RTL of this commit.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ops per cycle, benchmark loop, micro-op cache enabled | at least 7.2 | 7.97 at both placements, with 99.6% of the window's blocks from the micro-op cache | `make test-top_perf_uop_aligned`, `test-top_perf_uop_cross8k` |
| Ops per cycle, benchmark loop, micro-op cache disabled | at least 5.0 | 8.00 at three placements | `make test-top_perf_cache_aligned`, `test-top_perf_cache_cross8k`, `test-top_perf_cache_shifted` |
| Back-end redirect to first op, micro-op hit, `CTRL` at reset (micro-op cache on) | at most 5 cycles | at most 5 in every case: first op plain (2,568 and 2,568), a fused pair (111), an s3 override in the release cycle (77), and targets at every op offset and in an entry's second line; 2,954 and 2,952 redirects, mean 5.00 | `make test-top_latency_uop` |
| Back-end redirect to first op, cache hit after a micro-op miss, `CTRL` at reset (micro-op cache on) | at most 8 cycles | 6 in each of 255 and 257 redirects, none left out for an L2 read | `make test-top_latency_uop` |
| Back-end redirect to first op, cache hit, `CTRL.UOP_CACHE` clear | at most 8 cycles | at most 6 and a mean of 6.00 over 219 redirects, and 6 in each of 2,915 over every case of the cases program | `make test-top_latency_cache`, `test-top_latency_cache_cases` |
| Direction mispredictions after warm-up, periodic loop exits (periods 1 to 16) and correlated branches | under 2% | 0.23%; 0.61% and 0.45% with resolution delayed 1 to 40 cycles and replays; 10.49% with the local history off (`CTRL.LOCAL` clear) | `make test-top_direction`, `test-top_direction_delays`, `test-top_direction_local_off` |
| Direction mispredictions after warm-up, sixteen interleaved periodic patterns that are not loop exits (periods 2 to 16), correlated branches and a nested loop | under 2% | 0.51% | `make test-top_direction_patterns` |
| Return mispredictions after warm-up, call depth within 32 | zero | 0 of 5,489 and 0 of 5,491 | `make test-top_ras_calls` |
| Indirect mispredictions, targets more than 8 MiB apart | well below the FTB alone | 0.00% with ITTAGE, 100% without | `make test-top_ittage`, `test-top_ittage_off` |
| Indirect mispredictions, targets on outcomes older than four branches | well below the FTB alone | 0.00% with ITTAGE, 75.08% without | `make test-top_ittage_long`, `test-top_ittage_long_off` |
| Cold code, prefetcher on against off | fewer miss stalls | 17.3% fewer empty cycles, 15.9% fewer cycles | `make test-top_pf_cold` |
| Hot loop whose instruction cache lines are evicted while the micro-op cache holds it | ops per cycle unchanged, no miss | 7.96 ops per cycle after eviction against 7.33 and 7.40 without, no read of its lines | `make test-top_uop_evict` |
| Clock of the whole block at full size, ASAP7 slow corner, before layout | 333 MHz | met, 20 ps of slack | `make synth` |
| Layout of each unit: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to its RTL | every unit | met: all eleven units and parts pass every check, worst setup 37 ps (`lvf_fetch_mem`, WC) and worst hold 6 ps (BC) | `make pnr-UNIT`, `doc/layout.rst` |
| Synthesized netlist of the whole block: one top-level test, and reset from X with every control output known | pass | pass | `make pnr-gates-test`, `make pnr-gates-reset` |
| Line and branch coverage of the shipped RTL, each unit and the block | at least 90% each | lines 98.5% (FTQ) to 100% per unit, 99.7% (4,271 of 4,285) for the block; branches 95.1% (commit) to 100%, 98.6% (1,433 of 1,453) for the block | `make coverage` |
| Cover points of the test plan | every one hit | 82 of 82 | `make coverage` |
| BPU blocks per cycle, benchmark loop, TAGE-SC off (the BPU testbench does not model it) | 1.0 (plan) | 1.00 contiguous, 0.965 scattered over 64 KiB and 0.972 over 1 MiB, each within the plan's 27 lost cycles per iteration, 1.00 in two pieces 512 KiB apart | `make test-bpu_bench_aligned` and the other `bpu_bench_*` |

Synthesis of the whole block at full size (846,395 cells, 153,859 flops)
meets 333 MHz at the ASAP7 slow corner before layout with 20 ps of slack
(`make synth`). With the units kept as hierarchy, so that no logic moves
across their edges, it misses by 147 ps (`make synth-kept`), on the BPU
core's writes of the FTQ's redirect snapshots, although the BPU and the FTQ
synthesized alone meet. The unit tops, each timed alone with the block's
port budgets, are in `doc/synthesis.rst`.

Place and route lays the block out unit by unit on ASAP7 at 333 MHz from one
config (`syn/layout`), because the block is about 846,000 cells. The BPU is
laid out as its core (`lvf_bpu_core`) and its TAGE-SC, FTB and ITTAGE parts,
the IFU with the micro-op cache inside it and the micro-op cache once more
alone, and the FTQ at 8 of its 64 entries. The port delays of each unit are
generated from the block's synthesis with the units kept as hierarchy, the
maximums at SS and the minimums over SS and FF, so hold is checked at BC with
delays the fast corner can give. `make pnr` fails when any unit misses a
check. Each
routed netlist is proved equal to its synthesized netlist, and that to the
RTL, one way where synthesis merged registers. Every row below comes from
`make pnr-UNIT` on the RTL and port delays of this commit, and
`doc/layout.rst` gives every figure.

| Unit | Result |
|---|---|
| `lvf_bpu_core`, TAGE-SC, FTB, ITTAGE | pass every check |
| FTQ at 8 entries | passes every check |
| `lvf_commit`, `lvf_regs`, `lvf_ibuf` | pass every check |
| micro-op cache | passes every check |
| `lvf_fetch_mem` | passes every check |
| `lvf_ifu` | passes every check |

The FTQ's pointer order, no reuse of an entry before commit,
exactly-once commit, its send within the cycle and its BPU restart in the
next cycle are proved unbounded at eight entries. The MSHRs (one MSHR per
line, each beat to its owner, done within a cycle of the last beat) and the
request queue's deferred kills and micro-op verdicts (a served request is
never replayed and leaves from the head, a parked one replays only after its
verdict) are proved unbounded at their full size, and
the instruction buffer (nothing lost, copied or reordered) at its full size
for 7 cycles from reset (`make formal`, `doc/formal.rst`). A served request
of the request queue never owns the demand walk, proved unbounded. Of the 71
rows of the mutant table, 66 are killed by their tests, five are proved
equivalent and none is waived (`make mutants`, which prints these counts,
`doc/mutants.rst`).

## Running

You need the machine's simulator, synthesis tool, Verilator 5.052, slang and
Verible, plus `gcc-riscv64-unknown-elf` and `qemu-system-misc` from Debian.
`.ci/run` installs the Debian packages and runs the test command:

```
make -k -j$(nproc) lint test elab coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped file list |
| `make test` | every registered test, with a summary line `N passed, N failed` |
| `make test-NAME` | one test, all its seeds (`make list-tests` lists them) |
| `make elab` | the synthesis tool's check for latches, loops and bad drivers |
| `make mutants`, `make mutants-ci` | the mutant table (`doc/mutants.rst`) |
| `make formal` | the proofs of the FTQ, the instruction buffer, the MSHRs and the request queue (`doc/formal.rst`) |
| `make vl-smoke`, `make vl-test-NAME` | top-level tests under Verilator (`doc/verification.rst`) |
| `make coverage` | every simulation test under Verilator with line, branch and cover-point coverage, and its report (`doc/verification.rst`, Coverage) |
| `make synth`, `make synth-UNIT` | synthesis and timing at the slow corner |
| `make pnr`, `make pnr-UNIT` | place and route of each unit, its figures and the equivalence of its routed netlist, and the gate-level checks (`doc/layout.rst`) |
| `make pnr-gates-test`, `make pnr-gates-reset` | `top_straight` and a reset from X on the whole block's synthesized netlist |

The test programs are built from `dv/tests/cases` with the RISC-V cross
compiler, and their committed-instruction traces come from
`qemu-system-riscv64`. The requirements name Spike for the trace, but Spike
is not served by the package registries this project can use, so QEMU, the
nearest served instruction-set simulator, takes its place.

Which tool runs each step, and their versions, is in `tools/README.rst`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers and counters, reset and the outcome where requests meet |
| `doc/microarchitecture.rst` | how the units work together |
| `doc/bpu.rst`, `doc/ftq.rst`, `doc/commit.rst`, `doc/memory.rst`, `doc/ifu.rst`, `doc/memories.rst` | the units (the micro-op cache is in `doc/ifu.rst`, TAGE-SC, ITTAGE and the return stack in `doc/bpu.rst`, the prefetcher in `doc/memory.rst`) |
| `doc/design_review.rst` | review cases, fixes and the tests that cover them |
| `doc/verification.rst`, `doc/verification_units.rst`, `doc/verification_bpu.rst` | testbenches, models and test plan |
| `doc/formal.rst`, `doc/mutants.rst` | proofs and the mutant table |
| `doc/synthesis.rst` | constraints and synthesis results |
| `doc/layout.rst` | place and route, results per unit and the gate-level checks |

## Known issues

Checks and features not built yet:

- Two-thread fetch (SMT), the first item of the requirements' later work, is
  not built yet.
- No formal proof covers completion by op, the return stack, the micro-op
  cache or the prefetcher, and the progress proofs cover only the FTQ's send
  and BPU restart (`doc/formal.rst`, What is not proved).
- The instruction buffer proof is bounded at 7 cycles from reset, so the
  read pointer's wrap after a full buffer is checked only in simulation
  (`doc/formal.rst`, What is not proved).
- A read beat or walker response from before a reset that arrives after an
  MSHR or walk slot reuses its ID is taken as the answer to the new request,
  so an L2 or page walker that does not reset with the block must finish or
  drop such requests first. The MSHR proof assumes that no such beat arrives
  (`doc/memory.rst`, Limitations).
- The instruction cache, ITLB, micro-op, prefetch and IFU redirect counters
  are tested against bounds only, because their events are not seen at the
  ports (`doc/verification.rst`, Limits).
- The access fault of a 32-bit instruction split at the end of memory is
  tested through PMP, not through an AXI error (`doc/verification.rst`,
  Limits).
- `plru`, `fifo` and `fifo_random_init` do not run under Verilator, so
  `make coverage` leaves them out (`doc/verification.rst`, Coverage).
- `make coverage` leaves a few lines and branches unreached, among them the
  `PARITY_ERRORS` saturation, which no test can reach
  (`doc/verification.rst`, Coverage).

Misses and weaknesses:

- The full-size FTQ is laid out only at 8 entries, so its back-end redirect
  path at 64 entries is timed only in synthesis, and skew between units is
  covered only by the 20 ps hold margin of the port delays
  (`doc/layout.rst`, Known issues).
- `make synth-kept` misses by 147 ps on paths that the flat block meets, so
  the generated port delays of the BPU core and the FTQ are pessimistic
  (`doc/synthesis.rst`, Known issues).
- `top_uop_fence_fill_late` seed 1 reaches 177 micro-op hits against its
  bound of 200 since the check stage's writeback is registered, for a cause
  not yet found (`dv/known_issues.txt`).
- The local history tracks only 32 branches, and its pointers add 12,288
  flops to the FTQ snapshots (`doc/bpu.rst`, Limitations).
- When both skip forms are cached and the block ahead was not found, the
  micro-op lookup expects skip 0, so a block that needs skip 1 takes the
  cache path (`doc/ifu.rst`, Limitations).
- A micro-op fill that completes while the previous fill's line 1 waits is
  dropped, because the fill holds one block at a time (`doc/ifu.rst`,
  Limitations).
- A micro-op parity drop can clear a line that a fill has just written into
  the same way, which costs a refill, never a wrong op (`doc/ifu.rst`,
  Limitations).
- An `sfence.vma` that names an address clears every non-global micro-op
  cache line of its ASID, because lines do not record their page size
  (`doc/ifu.rst`, Limitations).
- The mutant equivalence job `lvf_ifu_ftq_pair`, which no row uses, reports
  an unchanged copy of the current sources as different
  (`doc/mutants.rst`, Deciding a row).
- The prefetcher does not consult the micro-op cache, so it still reads the
  lines of blocks that hit there (`doc/memory.rst`, Limitations).
- Prefetches hold at most two MSHRs, probe the tags only when the demand
  path leaves them idle, and still read the lines of blocks that an IFU
  redirect or override removed (`doc/memory.rst`, Limitations).
- The return stack mispredicts the returns past the 32 most recent calls of
  a deeper chain (`doc/bpu.rst`, Limitations).
- An unpredicted indirect call whose target equals the predicted next PC is
  pushed only at its back-end redirect, so an earlier return mispredicts
  (`doc/bpu.rst`, Limitations).
- TAGE-SC can lose a training step to a second packet for the same entry,
  and a stale useful counter can undo an aging clear (`doc/bpu.rst`,
  Limitations).
- The jump slot of a fused pair that a taken branch before it evicts leaves
  the entry's `fall_through` at the jump, which costs one cut end and a
  rebuild of the entry (`doc/commit.rst`, Limitations).
- An FTB fill is dropped after more than 16 writes of its bank between
  lookup and training, which costs accuracy, never correctness
  (`doc/bpu.rst`, Limitations).
- `bpu_bench_scatter1m` takes an IFU redirect per iteration that a real
  program would not, because its closing `bne` is out of a branch's reach
  (`doc/verification_bpu.rst`, Directed sequences).
- The FTQ moves `ifu_wb_ptr` back on a second writeback of the oldest entry
  while all 64 are written back, which the IFU never sends
  (`doc/ftq.rst`, Limitations).

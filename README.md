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
| IFU | F0 to F5, 17-parcel predecode with the spill bit kept per FTQ entry, RVC expansion, lui/addi, auipc/jalr and slli/srli fusion, merge of the two fetch paths in FTQ order, check stage with IFU redirects (missed returns to the return stack's top included) |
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
| Back-end redirect to first op, micro-op hit | at most 5 cycles | at most 5 in every case: first op plain (2,475), a fused pair (107), a branch or jump (198), an s3 override in the release cycle (57), and targets at every op offset and in an entry's second line; 2,837 redirects, mean 5.00 | `make test-top_latency_uop` |
| Back-end redirect to first op, cache hit | at most 8 cycles | at most 6, mean 5.70; at most 6 in every case of the micro-op test program | `make test-top_latency_cache`, `test-top_latency_cache_cases` |
| Direction mispredictions after warm-up, periodic loop exits (periods 1 to 16) and correlated branches | under 2% | 0.23%; 0.62% and 0.68% with resolution delayed 1 to 40 cycles and replays; 10.62% with the local history off (`CTRL.LOCAL` clear) | `make test-top_direction`, `test-top_direction_delays`, `test-top_direction_local_off` |
| Direction mispredictions after warm-up, sixteen interleaved periodic patterns that are not loop exits (periods 2 to 16), correlated branches and a nested loop | under 2% | 0.49% | `make test-top_direction_patterns` |
| Return mispredictions after warm-up, call depth within 32 | zero | 0 of 5,481 and 0 of 5,493 | `make test-top_ras_calls` |
| Indirect mispredictions, targets more than 8 MiB apart | well below the FTB alone | 0.00% with ITTAGE, 100% without | `make test-top_ittage`, `test-top_ittage_off` |
| Indirect mispredictions, targets on outcomes older than four branches | well below the FTB alone | 0.00% with ITTAGE, 76.91% without | `make test-top_ittage_long`, `test-top_ittage_long_off` |
| Cold code, prefetcher on against off | fewer miss stalls | 16.5% fewer empty cycles, 15.2% fewer cycles | `make test-top_pf_cold` |
| Hot loop whose instruction cache lines are evicted while the micro-op cache holds it | ops per cycle unchanged, no miss | 7.96 ops per cycle after eviction against 7.37 and 7.31 without, no read of its lines | `make test-top_uop_evict` |
| Clock of the whole block at full size, ASAP7 slow corner, before layout | 333 MHz | met, 78 ps of slack | `make synth` |
| Layout of each unit: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to its RTL | every unit | missed: of ten units and parts laid out, only `lvf_regs`, ITTAGE and `lvf_commit` pass every check on this release's RTL with the generated port delays (the rows below) | `make pnr-UNIT`, `doc/layout.rst` |
| Synthesized netlist of the whole block: one top-level test, and reset from X with every control output known | pass | pass, `top_straight` and reset from X | `make pnr-gates-test`, `make pnr-gates-reset` |
| Line and branch coverage of the shipped RTL, each unit and the block | at least 90% each | lines 98.7% (registers) to 100% per unit, 99.7% (4,165 of 4,177) for the block; branches 94.9% (commit) to 100%, 98.7% (1,394 of 1,412) for the block | `make coverage` |
| Cover points of the test plan | every one hit | 40 of 40 | `make coverage` |
| BPU blocks per cycle, benchmark loop, TAGE-SC off (the BPU testbench does not model it) | 1.0 (plan) | 1.00 contiguous, 1.00 scattered over 64 KiB, 0.965 over 1 MiB, 1.00 in two pieces 512 KiB apart | `make test-bpu_bench_aligned` and the other `bpu_bench_*` |

Synthesis of the whole block at full size (842,957 cells, 153,753 flops,
144 RAM macros) meets 333 MHz at the ASAP7 slow corner before layout with
78 ps of slack (`make synth`). The unit tops, each timed alone with the
block's port budgets, are in `doc/synthesis.rst`.

Place and route lays the block out unit by unit on ASAP7 at 333 MHz from one
config (`syn/layout`), because the block is about 843,000 cells. The BPU is
laid out as its TAGE-SC, FTB and ITTAGE parts, and the FTQ at 8 of its 64
entries. The port delays of each unit are generated from the block's
synthesis with the units kept as hierarchy. The whole block's synthesized
netlist passes `top_straight` and leaves reset with every control output
known from X. `doc/layout.rst` gives every figure and the settings of each
run.

| Unit | Cells | Result | RTL and constraints |
|---|---|---|---|
| `lvf_regs` | 9,692 | passes every check | this release, generated port delays |
| ITTAGE | 6,152 | passes every check | this release, generated port delays |
| `lvf_commit` | 13,584 | passes every check, proved one way as synthesis merged registers | this release, generated port delays |
| FTB | 23,435 | passes every check | this release, uniform port budgets |
| FTQ at 8 entries | 63,022 | routed, no DRC violation, timing met; no proof answer | this release, uniform port budgets |
| `lvf_ibuf` | 92,908 | passes every check | this release, uniform port budgets |
| micro-op cache | 73,745 | timing met with estimated parasitics; 118 DRC violations, no proof answer | before the data read slices |
| `lvf_fetch_mem` | 164,731 | routed, no DRC violation, timing met; no proof answer | before the micro-op lookup verdict |
| `lvf_ifu` | 122,562 | router stopped: 84 open nets, 3,218 DRC violations, setup -381 ps | port delays from the RTL before the timing fixes |
| TAGE-SC | 65,302 | routed, timing met with estimated parasitics; 1,799 DRC violations, proof found it different | port delays from the RTL before the timing fixes |

The FTQ's pointer order, no reuse of an entry before commit,
exactly-once commit, its send within the cycle and its BPU restart in the
next cycle are proved unbounded at eight entries. The MSHRs (one MSHR per
line, each beat to its owner, done within a cycle of the last beat) and the
request queue's deferred kills and micro-op verdicts (a served request is
never replayed and leaves from the head, a parked one replays only after its
verdict) are proved unbounded at their full size, and
the instruction buffer (nothing lost, copied or reordered) at its full size
for 7 cycles from reset (`make formal`, `doc/formal.rst`). Of the 66 rows
of the mutant table, 61 are killed by their tests, three are proved
equivalent and two are waived with their reasons (`make mutants`,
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

Checks not built yet:

- No formal proof covers completion by op, the return stack, the micro-op
  cache or the prefetcher, and the progress proofs bound only the FTQ's send
  and its BPU restart (`doc/formal.rst`, What is not proved).
- The instruction buffer proof is bounded at 7 cycles from reset, so the
  read pointer going round the end after a full buffer is checked only in
  simulation. No unbounded proof of it was obtained.
- A read data beat that arrives after reset for a read made before it is
  dropped only until an MSHR uses its ID again. A later one would be taken
  as data of the new read. The MSHR proof assumes that the L2 sends none
  (`doc/formal.rst`, MSHRs), so the L2 must finish a read cut by reset
  before the block reads again on its ID.

Misses and weaknesses:

- Layout (`doc/layout.rst`, Known issues) misses the requirements' figure
  after two attempts: only `lvf_regs`, ITTAGE and `lvf_commit` pass every
  check on this release's RTL with the generated port delays. The IFU's
  router stopped with 84 open nets and 3,218 DRC violations and missed setup
  by 381 ps on a path from the check stage into the FTQ with no register
  between, TAGE-SC leaves 1,799 router DRC violations and its routed netlist
  was found different from its RTL (cause not found), and the micro-op cache
  leaves 118 at its register file pins. The proofs of the fetch memory side
  and the 8-entry FTQ gave no answer. The FTB, the fetch memory side, the
  instruction buffer, the micro-op cache and the 8-entry FTQ were laid out
  with the uniform port budgets, the fetch memory side on the RTL before the
  micro-op lookup verdict and the micro-op cache before its data read
  slices. The rest of the BPU has no top, and the full-size FTQ's back-end
  redirect path is timed only in synthesis, where it misses alone by 122 ps
  and meets in the whole block.
- The local history holds s1 while one of its entries has 45 outcomes in
  flight, also with `CTRL.LOCAL` clear, so a one-block loop runs at most
  about 45 iterations ahead of commit (`bpu_random` seed 2 holds s1 in
  thousands of cycles while its back end stalls). It tracks 32 branches
  (`doc/bpu.rst`, Limitations). Each FTQ snapshot holds 192 bits of local
  history pointers (12,288 flops). With it, the mean cache-hit redirect
  latency of `top_latency_cache` rose from 5.51 to 5.70 cycles (the maximum
  stays 6).
- The request queue keeps the demand walk owner when it drops a served head.
  This is safe only while a served request never owns a walk, which F2 and
  the micro-op cache ensure but no proof covers (`doc/formal.rst`, What is
  not proved).
- When both skip forms of a start PC are cached and the block ahead was not
  found in the micro-op cache, the lookup expects skip 0, so a block that
  needs skip 1 then takes the cache path.
- The prefetcher does not consult the micro-op cache, so the lines of a
  block that hits are still prefetched when it is more than 8 entries ahead
  of the demand fetch (`doc/memory.rst`, Lookup verdict).
- A micro-op fill that completes while line 1 of the previous fill waits is
  dropped, and an `sfence.vma` that names an address clears every
  non-global line of its ASID (or every line), because lines do not record
  their page size.
- The return stack shares no entry between repeated pushes of one address,
  so the returns past the 32 most recent calls of a deeper chain are
  mispredicted (`doc/bpu.rst`, Committed stack). An indirect call that is not predicted
  and whose target equals the block's predicted next PC is pushed only when
  the back end redirects on it, so a return fetched before that redirect is
  mispredicted.
- TAGE-SC trains from the counters read at prediction, so a second packet
  for an entry that was looked up before the first one was written
  overwrites that step. Training prefers the useful counters of the last 8
  rows it wrote per table to the meta, and a stale counter of an older row
  can undo an aging clear (`doc/bpu.rst`, TAGE-SC).
- Prefetches may hold only two of the four MSHRs, the tag probe runs only in
  cycles in which the demand path leaves the tag arrays idle, and
  prefetches of blocks that an IFU redirect or an override removes still
  read their lines (`doc/memory.rst`, Prefetcher).
- Under Verilator, whose seeds draw other random numbers than the
  simulator, `top_uop_paths` seed 2 shows one loop window under its bound of
  5 micro-op hits (set 0 of that program receives more hot lines than its 8
  ways), and `local_random` seed 1 reaches 1 local history allocation
  against its bound of 10. `make coverage` lists both in
  `dv/coverage/known_issues.txt`.
- A unit test's seed value is drawn from `$urandom` under the simulator's
  seed unless `+seed=N` is given, and that draw depends on the order of the
  testbench's processes. `bpu_random` and `bpu_tage_on` with
  `+seed=202866261` reach the IFU redirect scenario 5 and 6 times against its
  bound of 10, so that bound holds for the registered seeds only.
- No lint build reads the testbench files, and slang refuses the FTQ
  testbench's `'{default: '0}` on structs with enum fields.
- `plru`, `fifo` and `fifo_random_init` do not run under Verilator 5.052
  (`dv/coverage/exclusions.txt` gives the reasons), so `make coverage` leaves
  them out. The top-level tests reach both pieces.
- `make coverage` leaves 12 lines and 18 branches unreached
  (`build/coverage/holes.txt`). Among them are the IFU's held redirect
  fetch, which `top_fetch_hold` does not reach (it fails as a known issue),
  one of the check stage's two false-hit arms, and the saturation of
  `PARITY_ERRORS`, which no test can reach because the register is
  read-only from a reset value of 0 and needs at least 2^31 cycles of parity
  events. In the pre-landing run of `.ci/run` the six checks took 30 minutes
  at `-j8` on a shared machine, the coverage builds most of it.
- A probe of `top_fetch_hold` saw the memory side take requests in fill
  cycles. The RTL refuses one only while the request in F1 cannot read the
  arrays, and the memory side's document (Window requests), which said every
  fill cycle, now says so. By reasoning, an IFU redirect's target is refused
  only while a request older than the redirect replays or four such requests
  are held, which no test program makes happen.
- The counter tests check the instruction cache, ITLB, micro-op,
  prefetch and IFU redirect counters against bounds only, because their
  events are not seen at the ports (`doc/interface.rst`, Performance
  counters, gives the bound of each).
- An FTB fill is dropped when more than 16 writes of its bank happen between
  the block's lookup and its training, so cold code with a stalled back end
  can take more than one pass to reach the FTB, and an update can still
  overwrite another one in flight for the same entry (`doc/bpu.rst`,
  Repeated misses). This costs prediction accuracy, never correctness.
- The scattered benchmark placements close their loop with a `bne` farther
  away than a conditional branch reaches, so `bpu_bench_scatter1m` includes
  an IFU redirect per iteration that a real program would not have.
- The FTQ moves `ifu_wb_ptr` back if the IFU writes back the oldest entry a
  second time while every entry is written back. The IFU never does this, the
  proof assumes it does not, and the simulation checker asserts it.
- The access-fault form of a 32-bit instruction split at the end of memory
  is covered through PMP (`top_pmp`), not through an AXI error.

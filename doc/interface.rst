Lavenham-FE interface
=====================

Lavenham-FE is a decoupled RV64GC instruction front end. It predicts fetch
blocks, fetches and predecodes them, and delivers up to eight ops per cycle to
the back end. The back end returns branch outcomes and exceptions as
redirects, retires ops through the commit lanes, and reads predicted PCs
through the PC read ports. The page walker and the L2 sit outside the block.
This document specifies the ports and registers of ``lvf_top``.

Clock and reset
---------------

The block has one clock, ``clk`` (target 333 MHz), and one synchronous
active-low reset, ``rst_n``. Every input is sampled and every output changes
on the rising edge of ``clk``.

From the first rising edge of ``clk`` with ``rst_n`` low until it rises, no
port starts or accepts a transfer: ``dlv_valid``, ``axi_arvalid``,
``axi_rready``, ``ptw_req_valid`` and ``apb_pready`` are low.
You must hold ``boot_pc`` stable while ``rst_n`` is low. Fetch starts there
when initialization ends.

After ``rst_n`` rises, the block clears its predictor and cache arrays in at
most 2,048 cycles (the micro-op cache is empty at once). Meanwhile the APB
port answers normally, ``STATUS.INIT_DONE`` reads 0, and every other port is
idle.

The back end, page walker and L2 are expected to reset with the block. A read
data beat or walker response that arrives after reset for a request made
before it is accepted and dropped while no request of its ID is outstanding.
Nothing at the ports tells it from an answer to a new request of that ID, so
a walker or L2 that does not reset with the block must finish or drop a
request cut by the reset before the block sends a new one with that ID.

Conventions
-----------

Program counters are 64 bits at the ports. The block keeps 50 bits and
sign-extends bit 49 on the way out.

A fetch block starts at a 2-byte aligned PC and holds the instructions whose
first 16-bit parcel lies in the next 32 bytes, so the last one can extend two
bytes further. Each block occupies one entry of the 64-entry fetch target
queue (FTQ), and an op names its block by an FTQ pointer and an offset.

===========  =====  ====================================================
Field        Width  Meaning
===========  =====  ====================================================
FTQ pointer  7      Bit 6 is a wrap flag that toggles each time the
                    index passes 63. Bits 5:0 are the entry index.

FTQ offset   4      Parcel number (0 to 15) of the op's first byte from
                    the block's start PC, so ``pc = start_pc + 2 *
                    offset``.
===========  =====  ====================================================

A pointer ``a`` is younger than ``b`` when ``a[5:0] > b[5:0]`` with equal wrap
flags, or ``a[5:0] < b[5:0]`` with different ones. At most 64 entries are
live at once. A fused op carries two instructions and uses the offset of the
first.

Port groups
-----------

Clock, reset and boot
~~~~~~~~~~~~~~~~~~~~~

===========  ===  =====  ========================================
Port         Dir  Width  Meaning
===========  ===  =====  ========================================
``clk``      in   1      Clock.

``rst_n``    in   1      Synchronous reset, active low.

``boot_pc``  in   64     First fetch address, registered while
                         ``rst_n`` is low.
===========  ===  =====  ========================================

Delivery
~~~~~~~~

Eight lanes share one handshake, and every port but ``dlv_ready`` is per
lane. Valid lanes are contiguous from lane 0, the oldest. A bundle transfers
when ``dlv_valid[0]`` and ``dlv_ready`` are high, and is held unchanged while
``dlv_ready`` is low, unless a redirect removes it.

=========================  =====  ==============================================
Port                       Width  Meaning
=========================  =====  ==============================================
``dlv_valid``              1      The lane holds an op.

``dlv_ready``              1      Input. The back end takes the bundle.

``dlv_pc``                 64     PC of the op, or of its first instruction when
                                  fused.

``dlv_inst``               32     Instruction after RVC expansion.

``dlv_raw``                32     Instruction as fetched. A compressed one is in
                                  bits 15:0 with bits 31:16 zero.

``dlv_rvc``                1      The instruction was compressed.

``dlv_fusion``             2      Fusion kind, 0 for none (see below).

``dlv_inst2``              32     As the three above, for a fused pair's second
                                  instruction. Zero when not fused.

``dlv_raw2``               32

``dlv_rvc2``               1

``dlv_ftq_ptr``            7      FTQ pointer of the op's block.

``dlv_ftq_offset``         4      Offset of the op in its block.

``dlv_exc_valid``          1      The op raised an exception during fetch. Its
                                  instruction fields are undefined.

``dlv_exc_cause``          4      1 instruction access fault, 12 instruction
                                  page fault.

``dlv_exc_second_half``    1      The fault belongs to the second half of a
                                  32-bit instruction that crosses into a failing
                                  page or line, so the faulting address is ``pc
                                  + 2``.
=========================  =====  ==============================================

Ops are delivered along the predicted path in program order, starting after a
redirect with the op at the target. The ops of one FTQ entry are delivered in
order, possibly over several bundles, with no op of another entry between
them. The next entry starts at the predicted next PC that the
PC read ports show for the entry before it, also when a jalr ended that
entry's ops early (``pcr_taken_valid``). Its first op is at its start PC,
or two bytes later when the previous entry's last instruction ran into it.

A reserved or illegal compressed encoding is delivered with ``dlv_rvc`` set
and ``dlv_inst`` holding the 16 bits zero-extended, which decode as illegal.
The ops after a faulting op in its block are not delivered, and the back end
discards any later blocks when it takes the trap.

Fusion joins two adjacent instructions of one block that chain through one
register ``rd``, which is never ``x0``. Either may be compressed.

* ``dlv_fusion`` 1: ``lui rd`` then ``addi rd, rd`` or ``addiw rd, rd``.
* ``dlv_fusion`` 2: ``auipc rd`` then ``jalr`` with ``rs1 = rd``.
* ``dlv_fusion`` 3: ``slli rd, rs, n`` then ``srli rd, rd, n``.

A pair is never fused across an exception, a page boundary or a block end,
or while ``CTRL.FUSION`` is 0.

A canonical address has bits 63:38 equal in Sv39, bits 63:47 equal in Sv48,
and bits 63:48 zero in bare and machine mode. When a redirect target is not
canonical for the context that comes with it, the front end delivers one op
at the target with cause 12 (cause 1 in bare or machine mode), offset 0, and
the full 64-bit target unchanged in ``dlv_pc``. The entry's start PC at the
PC read ports is the low 50 bits of the target sign-extended.

Redirect
~~~~~~~~

One redirect port, without a ready, carries mispredictions, traps and every
change of context, at most one per cycle.

========================  =======  ========================================
Port                      Width    Meaning
========================  =======  ========================================
``rd_valid``              1        A redirect this cycle.

``rd_kind``               1        0 mispredict: the named op stays and
                                   every younger op is discarded. 1 flush:
                                   the named op and every younger op are
                                   discarded, and fetch restarts at the
                                   target.

``rd_ftq_ptr``            7        The op the redirect is for, as it was
                                   delivered.

``rd_ftq_offset``         4

``rd_target``             64       The address to fetch next.

``rd_taken``              1        Mispredict only: the control-flow
                                   instruction was taken.

``rd_fence_i``            1        Flush only: invalidate the instruction
                                   cache and the micro-op cache.

``rd_sfence_valid``       1        Flush only: an ``sfence.vma``.

``rd_sfence_addr_valid``  1        The ``sfence.vma`` names a virtual
                                   address, ``rd_sfence_addr``.

``rd_sfence_addr``        64

``rd_sfence_asid_valid``  1        The ``sfence.vma`` names an ASID,
                                   ``rd_sfence_asid``.

``rd_sfence_asid``        16

``rd_priv``               2        Privilege of the target: 0 user, 1
                                   supervisor, 3 machine.

``rd_satp_mode``          4        ``satp`` in force at the target. Mode 0
                                   bare, 8 Sv39, 9 Sv48.

``rd_satp_asid``          16

``rd_satp_ppn``           44

``rd_pmpcfg``             16 x 8   The 16 PMP configuration and address
                                   registers in force at the target.

``rd_pmpaddr``            16 x 54
========================  =======  ========================================

The context fields are loaded on every redirect, so the back end must drive
the full current context with each one. PMP follows the privileged
architecture with a 64-byte granule (G = 4), so a supervisor or user fetch
that matches no entry is denied.
The first fetch after reset runs in machine mode, bare, with every PMP entry
off.

A mispredict may name only a control-flow instruction, or a fused
``auipc``/``jalr`` pair, whose outcome differs from the prediction the back
end read through the PC read ports. A flush may name any delivered op. An
instruction that changes what the front end fetches but commits itself
(``fence.i``, ``sfence.vma``, a write of ``satp`` or a PMP register, ``mret``,
``sret``) is followed, in its commit cycle or later, by a flush of the next op
with the architectural next PC as the target. A trap is a flush of the
trapping op with the handler's address as the target. Either kind names only
a delivered op that is neither discarded nor committed, and redirects may come
in consecutive cycles.

A mispredict on a fused ``auipc``/``jalr`` pair counts as a mispredict of the
``jalr`` for training, history and return-stack repair.

Commit
~~~~~~

=================  =====  ========================================
Port (per lane)    Width  Meaning
=================  =====  ========================================
``cm_valid``       1      The lane retires an op.
``cm_ftq_ptr``     7      The retired op, as it was delivered.
``cm_ftq_offset``  4
=================  =====  ========================================

Valid lanes are contiguous from lane 0, the oldest, in program order. Every
delivered op that no redirect discards commits exactly once, in program
order, a fused op in one lane. An op named by a flush never commits, and one
named by a mispredict commits in the redirect cycle or later. Commit has no
backpressure. The FTQ frees an entry, and trains the predictors once for it,
when every op delivered from it has committed.

PC read
~~~~~~~

Four independent ports read a live FTQ entry's prediction.

====================  ===  =====  ========================================
Port                  Dir  Width  Meaning
====================  ===  =====  ========================================
``pcr_ftq_idx``       in   6      Entry index, in cycle n.

``pcr_start_pc``      out  64     Start PC of the entry, in cycle n+1.

``pcr_taken_valid``   out  1      The block ends with a predicted-taken
                                  control-flow instruction. A jalr other
                                  than a return that is not predicted
                                  taken ends the block's ops first, and
                                  the taken offset and next PC then keep
                                  the prediction, which can lie in or
                                  after it.

``pcr_taken_offset``  out  4      Its offset. A branch is predicted taken
                                  exactly when its offset equals this
                                  value and ``pcr_taken_valid`` is 1.

``pcr_next_pc``       out  64     The predicted start PC of the next
                                  block.
====================  ===  =====  ========================================

The data in cycle n+1 reflects every redirect up to and including cycle n. An
entry's prediction is final from the cycle after its first op transfers at
the delivery port until a redirect names the entry. A mispredict on the entry
replaces the taken offset and next PC with the resolved ones. The data for an
entry that is not live, or whose first op has not transferred, is undefined.

Page walker
~~~~~~~~~~~

At most one walk per ID is outstanding.

====================  ===  =====  ========================================
Port                  Dir  Width  Meaning
====================  ===  =====  ========================================
``ptw_req_valid``     out  1      Request handshake. Once raised, the
                                  request is held until accepted.

``ptw_req_ready``     in   1

``ptw_req_id``        out  1      0 demand, 1 prefetch.

``ptw_req_vpn``       out  36     Bits 47:12 of the sign-extended address.
                                  In Sv39 the upper 9 bits repeat address
                                  bit 38.

``ptw_req_mode``      out  4      8 Sv39 or 9 Sv48.

``ptw_req_asid``      out  16     ASID of the walk.

``ptw_req_root_ppn``  out  44     Root page table. The walker must walk
                                  from this root, not from the current
                                  ``satp``.

``ptw_resp_valid``    in   1      A response, taken in the same cycle.
                                  There is no ready.

``ptw_resp_id``       in   1      ID of the request answered.

``ptw_resp_ppn``      in   36     PPN of the leaf (physical address bits
                                  47:12). For a superpage the low PPN bits
                                  are ignored.

``ptw_resp_level``    in   2      Page size: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3
                                  512 GiB.

``ptw_resp_x``        in   1      The leaf's X bit.

``ptw_resp_u``        in   1      The leaf's U bit.

``ptw_resp_g``        in   1      The mapping is global.

``ptw_resp_fault``    in   2      0 none, 1 page fault, 2 access fault.
====================  ===  =====  ========================================

The walker checks valid and reserved encodings, the accessed bit, superpage
alignment and the physical address range. The front end checks X, and U
against the privilege: a fetch needs X, a user fetch needs U set and a
supervisor fetch needs U clear. A failed check or a walker page fault gives
the op cause 12, and a walker access fault gives cause 1.

Walks are made only in supervisor and user mode with ``satp`` mode Sv39 or
Sv48. A walk is outstanding from the cycle after its request is accepted and
must not be answered earlier. A response with no outstanding walk of its ID
is dropped. A walk answered with a fault is not kept in the ITLB, so the same
page is walked again for each fetch or prefetch that needs it, also while
delivery is stalled.

AXI4 read
~~~~~~~~~

The instruction cache reads 64-byte lines from the L2 on a 256-bit AXI4 read
master without write channels.

================  ===  =====  ========================================
Port              Dir  Width  Meaning
================  ===  =====  ========================================
``axi_arvalid``   out  1      Address handshake. ARVALID stays high
                              until accepted.

``axi_arready``   in   1

``axi_arid``      out  2      MSHR number.

``axi_araddr``    out  48     Line address, 64-byte aligned.

``axi_arlen``     out  8      Always 1 (two beats).

``axi_arsize``    out  3      Always 5 (32 bytes).

``axi_arburst``   out  2      Always 1 (INCR).

``axi_arcache``   out  4      Always 0b1111 (write-back, allocating).

``axi_arprot``    out  3      Bit 2 set (instruction), bit 1 clear
                              (secure), bit 0 set unless the fetch is
                              in user mode.

``axi_rvalid``    in   1      Data handshake. RREADY is high whenever
                              the block is out of reset.

``axi_rready``    out  1

``axi_rid``       in   2      Read ID.

``axi_rdata``     in   256    The first beat carries bytes 0 to 31 of
                              the line.

``axi_rresp``     in   2      Response.

``axi_rlast``     in   1      Last beat.
================  ===  =====  ========================================

Beats of different IDs may interleave, and the two beats of one ID arrive in
order. At most one read per ID is outstanding. An SLVERR or DECERR on
either beat leaves the line uninstalled. A demand fetch that needed the line
gets cause 1 on the ops whose bytes lie in it, and a prefetch is dropped. The
memory system checks the PMA execute attribute and must answer a fetch from
a non-executable region with an error.

APB registers
~~~~~~~~~~~~~

A 32-bit APB4 slave with ``apb_pready`` high in every access phase. Every
transfer needs its setup phase, where the address is decoded. Only the word
offsets in the register table are mapped. A read of any other address
returns 0, and a write to it or to a read-only register is ignored, both with
``apb_pslverr`` set. ``apb_pstrb`` selects the bytes written.

===============================================  ===  ========
Port                                             Dir  Width
===============================================  ===  ========
``apb_psel``, ``apb_penable``, ``apb_pwrite``    in   1 each
``apb_paddr``                                    in   12
``apb_pwdata``, ``apb_pstrb``                    in   32, 4
``apb_prdata``, ``apb_pready``, ``apb_pslverr``  out  32, 1, 1
===============================================  ===  ========

Registers
---------

Offsets are in bytes, and ``include/lvf_regs.h`` holds the same map.

======  =================  ======  ==========  ========================================
Offset  Name               Access  Reset       Content
======  =================  ======  ==========  ========================================
0x000   ``ID``             RO      0x4C564645  Block identifier.

0x004   ``VERSION``        RO      0x00010000  Major version in bits 31:16, minor in
                                               bits 15:0.

0x008   ``CTRL``           RW      0x000003FF  Enables, one bit each: 0 ``UOP_CACHE``,
                                               1 ``PREFETCH``, 2 ``NLP``, 3 ``UBTB``, 4
                                               ``TAGE``, 5 ``SC``, 6 ``ITTAGE``, 7
                                               ``RAS``, 8 ``FUSION``, 9 ``LOCAL``
                                               (local history directions). Bits 31:10
                                               read 0.

0x00C   ``STATUS``         RO      0           Bit 0 ``INIT_DONE``: array
                                               initialization after reset has finished.

0x010   ``PARITY_ERRORS``  RO      0           The events of ``ICACHE_PARITY_ERRORS``
                                               and ``UOP_PARITY_ERRORS`` together (up
                                               to 2 a cycle), each added at the end of
                                               its own cycle. Saturates at 0xFFFFFFFF.

0x014   ``PERF_CTRL``      RW      0           Bit 0 ``FREEZE``: the performance
                                               counters hold their values. Bit 1
                                               ``CLEAR``: writing 1 sets every
                                               performance counter to 0, and the bit
                                               reads 0. Bits 31:2 read 0.

0x100   counters           RW      0           To 0x1C4: the 25 performance counters,
                                               two words each.
======  =================  ======  ==========  ========================================

A ``CTRL`` enable acts on predictions, lookups and fusions that start in the
cycle after the write. Disabling a predictor or a cache changes timing only,
and its lines and entries are kept. Clearing ``FUSION`` stops the fusion of
ops fetched after the write, and micro-op cache lines filled before it keep
their fused pairs until they are invalidated or replaced.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Each performance counter is 64 bits. Counter ``k`` has its low word
(``_LO``, bits 31:0) at 0x100 + 8k and its high word (``_HI``, bits 63:32) at
0x104 + 8k. The counters are 0 after reset, count from the first cycle with
``rst_n`` high, and wrap from 2^64 - 1 to 0.

An event in cycle t is added at the end of cycle t+1, so a read whose access
phase is in cycle m returns every event up to and including cycle m-2 and
none of cycles m-1 and m.

Read the low word first, then the high word of the same counter. A ``_LO``
read returns bits 31:0 and, in the same cycle, copies bits 63:32 of that
value into a high-word buffer that remembers the counter number. A ``_HI``
read returns the buffer when the last ``_LO`` read was of the same counter,
and else bits 63:32 of the current count. Reset empties the
buffer, and only a ``_LO`` read changes it.

A write of a ``_LO`` or ``_HI`` word in cycle n replaces the bytes whose
``apb_pstrb`` bit is set, and the increment that lands at the end of cycle n
(the events of cycle n-1) is added to the result, carrying into the high
word if it overflows a written low word.

An event in cycle t counts only when ``FREEZE`` is 0 in cycle t, which also
holds for ``CYCLES``. A write of ``PERF_CTRL`` with ``apb_pstrb[0]`` set in
cycle n changes ``FREEZE`` from cycle n+1. A write in cycle n with
``apb_pstrb[0]`` and ``CLEAR`` set makes every counter 0 at the end of cycle n
and drops the events of cycles n-1 and n, so counting resumes with the events
of cycle n+1 and a read in cycle n+1 or n+2 returns 0. One write that sets
both ``FREEZE`` and ``CLEAR`` leaves every counter at 0 until ``FREEZE`` is
written 0. Neither bit acts on ``PARITY_ERRORS`` or on the high-word buffer.

Counter map
^^^^^^^^^^^

The last column gives the exact count, or the bound, that a testbench can
check from the delivery, redirect, walker and AXI ports. A bound holds for a
read in cycle m against the port events up to cycle m-2, counted from the same
reset with ``FREEZE`` at 0 throughout. After a clear, work started before it
can still produce counted events, which widens the bounds: by 64 blocks for
``BLOCKS_PREDICTED`` against the port and for the IFU counters against
``BLOCKS_PREDICTED``, by 2 for the overrides against ``BLOCKS_PREDICTED``, and
by four AR transfers and one walk request for the bounds against those ports.

==  ======  ==========================  ===  ==============================  ==================================
k   Offset  Name                        Inc  Event in cycle t                From the ports
==  ======  ==========================  ===  ==============================  ==================================
0   0x100   ``CYCLES``                  1    Every cycle.                    Exact.

1   0x108   ``OPS_DELIVERED``           0-8  The lanes transferred. A fused  Exact.
                                             op counts 1, and ops that a
                                             redirect in the same cycle
                                             drops count.

2   0x110   ``BACKEND_STALL_CYCLES``    1    ``dlv_valid[0]`` high and       Exact.
                                             ``dlv_ready`` low.

3   0x118   ``EMPTY_CYCLES``            1    ``dlv_ready`` high and          Exact.
                                             ``dlv_valid[0]`` low,
                                             initialization included.

4   0x120   ``BLOCKS_PREDICTED``        1    s1 writes a block into the FTQ  At least the transferred ops whose
                                             and ``bpu_ptr`` advances, even  FTQ pointer differs from that of
                                             if a redirect later removes     the op before them (the first
                                             it, but not when a redirect or  after reset or clear included), at
                                             override drops it in that       most ``CYCLES``.
                                             cycle.

5   0x128   ``S2_OVERRIDES``            1    The FTQ takes an s2 override    At most ``BLOCKS_PREDICTED``.
                                             of a live entry (no redirect
                                             or s3 override wins).

6   0x130   ``S3_OVERRIDES``            1    The FTQ takes an s3 override    At most ``BLOCKS_PREDICTED``.
                                             of a live entry (no redirect
                                             wins).

7   0x138   ``MISPREDICTS``             1    ``rd_valid`` high with          Exact.
                                             ``rd_kind`` 0.

8   0x140   ``FLUSHES``                 1    ``rd_valid`` high with          Exact.
                                             ``rd_kind`` 1.

9   0x148   ``IFU_FALSE_HITS``          1    The FTQ takes an IFU redirect   The six IFU counters together are
                                             (``rd_valid`` low, entry        at most ``BLOCKS_PREDICTED``.
                                             already sent to fetch) for a
                                             false hit.

10  0x150   ``IFU_MISSED_JALS``         1    The same, reason missed jal.    As above.

11  0x158   ``IFU_BAD_TARGETS``         1    The same, reason bad target.    As above.

12  0x160   ``IFU_MISSED_RETURNS``      1    The same, reason missed         As above.
                                             return.

13  0x168   ``IFU_CUT_ENDS``            1    The same, reason cut end.       As above.

14  0x170   ``IFU_SHORT_LINES``         1    The same, reason short lines.   As above.

15  0x178   ``ICACHE_LOOKUPS``          1    ``mem_events.icache_lookup``.   At most ``CYCLES``.

16  0x180   ``ICACHE_MISSES``           1    ``mem_events.icache_miss``.     At most ``ICACHE_LOOKUPS``, at
                                                                             least half the AR transfers minus
                                                                             ``PREFETCHES``.

17  0x188   ``ITLB_LOOKUPS``            0-2  ``mem_events.itlb_lookup``,     At most twice ``CYCLES``. Exactly
                                             bits set.                       0 while every fetch runs in
                                                                             machine mode or bare.

18  0x190   ``ITLB_MISSES``             0-2  ``mem_events.itlb_miss``, bits  At least the walk requests with ID
                                             set.                            0, at most ``ITLB_LOOKUPS``.
                                                                             Exactly 0 where ``ITLB_LOOKUPS``
                                                                             is.

19  0x198   ``WALKS``                   1    ``mem_events.walk``.            Exact.

20  0x1A0   ``UOP_LOOKUPS``             1    ``uop_events.lookup``.          At most ``CYCLES``. Exactly 0
                                                                             while ``CTRL.UOP_CACHE`` is 0.

21  0x1A8   ``UOP_HITS``                1    ``uop_events.hit``.             At most ``UOP_LOOKUPS``. Exactly 0
                                                                             where ``UOP_LOOKUPS`` is.

22  0x1B0   ``PREFETCHES``              1    ``mem_events.prefetch``.        At most the AR transfers plus 4.
                                                                             Exactly 0 while ``CTRL.PREFETCH``
                                                                             is 0.

23  0x1B8   ``ICACHE_PARITY_ERRORS``    1    ``mem_events.parity_error``.    Exact for a testbench that
                                                                             corrupts one way at a time and
                                                                             knows whether a lookup found it.

24  0x1C0   ``UOP_PARITY_ERRORS``       1    ``uop_events.parity_error``.    As for ``ICACHE_PARITY_ERRORS``,
                                                                             for micro-op cache lines.
==  ======  ==========================  ===  ==============================  ==================================

Event bundles
^^^^^^^^^^^^^

The memory side and the micro-op cache report their events in
``lvf_pkg::mem_events_t`` and ``lvf_pkg::uop_events_t``. Each field is high
for one cycle per event, in the cycle given here. A lookup completes F2 when
it leaves F2, whether it is answered, waits in the request queue or is killed
in that cycle. A lookup that ``resp_ready`` holds in F2 completes once, when
it leaves, and one killed while held does not complete. Every replay is a new
lookup, and prefetch probes are not lookups.

==============================  ==============================================
Field                           Event
==============================  ==============================================
``mem_events.icache_lookup``    A demand lookup completes F2 with line 0
                                translated and allowed (no ITLB miss,
                                translation or PMP exception, or AXI error
                                recorded for it). One per lookup, crossing or
                                not.

``mem_events.icache_miss``      In the same cycle, that lookup misses in line
                                0, or in line 1 of a crossing window when line
                                1 is also translated and allowed. A line with
                                a parity error misses, and a miss that joins
                                or waits for an MSHR counts.

``mem_events.itlb_lookup[0]``   A demand lookup completes F2 while fetches are
                                translated (supervisor or user mode with
                                ``satp`` mode Sv39 or Sv48).

``mem_events.itlb_lookup[1]``   In the same cycle, that lookup's window
                                crosses into the next page and line 0 was
                                translated and allowed, so line 1 used the
                                second ITLB port.

``mem_events.itlb_miss[l]``     ``itlb_lookup[l]`` is high and the ITLB held
                                no matching entry for that page. A line
                                resolved by a walker fault that the request
                                kept is a miss. A request that finds the
                                demand walk busy misses again after it.

``mem_events.walk``             A walk request of either ID transfers
                                (``ptw_req_valid`` and ``ptw_req_ready``
                                high).

``mem_events.prefetch``         A prefetch probe misses and allocates an MSHR,
                                which starts one AXI read. A probe that finds
                                its line cached or in flight, or is skipped,
                                does not count.

``mem_events.parity_error``     In the cycle after a demand lookup completes
                                F2, that lookup invalidates for a tag or data
                                parity error at least one way that no earlier
                                lookup has invalidated since its last fill. It
                                counts once however many ways it drops, and a
                                second lookup that reads the way before that
                                invalidation lands does not count.

``uop_events.lookup``           The micro-op cache decides hit or miss for a
                                fetch block while ``CTRL.UOP_CACHE`` is 1,
                                also for a lookup killed in that cycle or
                                repeated after a kill.

``uop_events.hit``              In the same cycle, that lookup hits, so the
                                block's ops come from the micro-op cache.

``uop_events.parity_error``     In the cycle after a micro-op cache lookup
                                decides, by the rule of
                                ``mem_events.parity_error`` applied to
                                micro-op cache lines.
==============================  ==============================================

Where requests meet
-------------------

========================================================  ========================================
Requests together                                         Outcome
========================================================  ========================================
A redirect and a delivery transfer                        The ops transferred in the redirect
                                                          cycle are younger than the redirect, and
                                                          the back end drops them.

A redirect and commit lanes                               Both take effect. The lanes may commit
                                                          ops older than the redirected op and,
                                                          for a mispredict, that op itself.

Back-end redirect, IFU redirect, s2 or s3 override        The back-end redirect wins, then the IFU
                                                          redirect, then s3 over s2. The others
                                                          are dropped, which shows at the ports
                                                          only as timing.

A redirect and a PC read of its entry                     A read in the redirect cycle sees it (PC
                                                          read).

``fence.i`` and line fills in flight                      Every instruction cache and micro-op
                                                          cache line is invalid from the cycle
                                                          after the redirect. Outstanding fills
                                                          complete on AXI and their data is
                                                          dropped.

``sfence.vma`` and walks in flight                        Matching ITLB entries are invalid from
                                                          the cycle after the redirect, except
                                                          global ones when it names an ASID. A
                                                          response in its cycle, or to a walk
                                                          requested before it, is dropped, and the
                                                          lookup walks again.

``sfence.vma`` and micro-op cache lines                   From the cycle after the redirect, no
                                                          line filled under the named ASID from a
                                                          non-global page is used. One that names
                                                          no ASID leaves no line in use.

New ``rd_pmpcfg`` or ``rd_pmpaddr`` and micro-op lines    Every line is invalid from the cycle
                                                          after the redirect.

A change of ``satp`` and walks in flight                  A response fills the ITLB for the
                                                          address space that requested the walk.

A demand fetch and a prefetch of one line                 One AXI read is made, and both wait for
                                                          it.

Reset and any transfer                                    Reset wins, and transfers in flight are
                                                          abandoned.

An APB read and a counter increment                       The read returns the count before that
                                                          cycle's increment (Performance
                                                          counters).
========================================================  ========================================

Performance figures
-------------------

These are the requirements' targets. The README gives the measured figures
with their make targets.

==========================================================  ==============================
Figure                                                      Target
==========================================================  ==============================
Ops per cycle, micro-op path, benchmark loop                at least 7.2

Ops per cycle, cache path (micro-op cache off), same loop   at least 5.0

Redirect to first op at the port, cache hit                 at most 8 cycles

The same, micro-op cache hit                                at most 5 cycles

Direction mispredictions after warm-up                      under 2% for periodic and
                                                            globally correlated patterns
                                                            with periods up to 16
==========================================================  ==============================

The benchmark loop has 2,000 4-byte instructions, none compressed or fusible,
in 63 segments (62 of 32 instructions and one of 16) aligned to 32 bytes.
Each segment ends in a ``jal`` to the next in a shuffled order, and the last
in a ``bne`` back to the first until the iteration count is reached.
``dlv_ready`` stays high. The figure is the ops delivered from the first op
of iteration 4 to the last op of iteration 13, divided by the cycles between
them. The loop is placed at several addresses, one across an 8 KiB
boundary.

Redirect latency counts from the cycle with ``rd_valid`` high (cycle 0) to
the first cycle with an op at the target valid at the delivery port, with
``dlv_ready`` high and the target's lines cached.

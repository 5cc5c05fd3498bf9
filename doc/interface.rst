Lavenham-FE interface
=====================

Lavenham-FE is a decoupled RV64GC instruction front end. It predicts fetch
blocks, fetches and predecodes them, and delivers up to eight ops per cycle to
the back end. The back end returns branch outcomes and exceptions as redirects,
retires ops through the commit lanes, and reads predicted PCs through the PC
read ports. The page walker and the L2 sit outside the block.

This document specifies everything you can see at the ports of ``lvf_top`` and
in its registers. The internal organization is described in the
microarchitecture specification.

Clock and reset
---------------

The block has one clock, ``clk``, with a target frequency of 333 MHz, and one
synchronous active-low reset, ``rst_n``. Every input is sampled and every
output changes on the rising edge of ``clk``. There is no other clock or reset
domain, so a reset always resets the whole block.

While ``rst_n`` is low, no port starts or accepts a transfer: ``dlv_valid``,
``axi_arvalid``, ``axi_rready``, ``ptw_req_valid`` and ``apb_pready`` are low.
You must hold ``boot_pc`` stable while ``rst_n`` is low. The block registers it
during reset and fetches from it when initialization ends.

After ``rst_n`` rises, the block clears its predictor and cache arrays. This
initialization takes at most 2,048 cycles. The micro-op cache is empty from
the first cycle after reset and adds nothing to it. During it, the APB port answers
normally and ``STATUS.INIT_DONE`` reads 0. The first op is delivered after
initialization. Every other port is idle.

The peers (back end, page walker and L2) are expected to reset with the block.
A read data beat or a walker response that arrives after reset for a request
made before it is accepted and dropped.

Conventions
-----------

Program counters are 64 bits at the ports. Internally the block keeps 50 bits
and sign-extends bit 49 on the way out, which covers a 48-bit physical address
in bare mode and a sign-extended Sv48 address.

A fetch block starts at a 2-byte aligned PC and holds the instructions whose
first 16-bit parcel lies in the next 32 bytes. The last one can extend two
bytes further. Each block occupies one entry of the 64-entry fetch target
queue (FTQ). An op names its block by an FTQ pointer and an offset:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - FTQ pointer
     - 7
     - Bit 6 is a wrap flag that toggles each time the index passes 63. Bits
       5:0 are the entry index.
   * - FTQ offset
     - 4
     - Parcel number (0 to 15) of the op's first byte, counted from the
       block's start PC, so ``pc = start_pc + 2 * offset``.

A pointer ``a`` is younger than ``b`` when the entries were allocated later,
which is ``a[5:0] > b[5:0]`` when the wrap flags are equal and
``a[5:0] < b[5:0]`` when they differ. At most 64 entries are live at once.

A fused op carries two instructions and uses the offset of its first one.

Port groups
-----------

Clock, reset and boot
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``boot_pc``
     - in
     - 64
     - First fetch address. Registered while ``rst_n`` is low.

Delivery
~~~~~~~~

Eight lanes share one handshake. Valid lanes are contiguous from lane 0. A
bundle transfers in a cycle where ``dlv_valid[0]`` and ``dlv_ready`` are both
high. While ``dlv_ready`` is low, the bundle is held unchanged, except that a
redirect removes it. Lane 0 holds the oldest op.

.. list-table::
   :header-rows: 1

   * - Port (per lane)
     - Width
     - Meaning
   * - ``dlv_valid``
     - 1
     - The lane holds an op.
   * - ``dlv_ready``
     - 1 (shared, in)
     - The back end takes the whole bundle.
   * - ``dlv_pc``
     - 64
     - PC of the op (of its first instruction when fused).
   * - ``dlv_inst``
     - 32
     - Instruction after RVC expansion.
   * - ``dlv_raw``
     - 32
     - Instruction as fetched. A compressed one is in bits 15:0 with bits
       31:16 zero.
   * - ``dlv_rvc``
     - 1
     - The instruction was compressed.
   * - ``dlv_fusion``
     - 2
     - 0 none, 1 ``lui`` then ``addi``/``addiw``, 2 ``auipc`` then ``jalr``,
       3 ``slli`` then ``srli``.
   * - ``dlv_inst2``, ``dlv_raw2``, ``dlv_rvc2``
     - 32, 32, 1
     - The second instruction of a fused pair, as above. Zero when not fused.
   * - ``dlv_ftq_ptr``
     - 7
     - FTQ pointer of the op's block.
   * - ``dlv_ftq_offset``
     - 4
     - Offset of the op in its block.
   * - ``dlv_exc_valid``
     - 1
     - The op raised an exception during fetch. Its instruction fields are
       undefined.
   * - ``dlv_exc_cause``
     - 4
     - 1 instruction access fault, 12 instruction page fault.
   * - ``dlv_exc_second_half``
     - 1
     - The fault belongs to the second half of a 32-bit instruction that
       crosses into a failing page or line, so the faulting address is
       ``pc + 2``.

The front end delivers ops along the predicted path in program order. After a
redirect, the first op delivered is the op at the redirect target. The ops of
one FTQ entry are delivered in order with no op of another entry between
them, though not always in one bundle, and the next entry starts
at the predicted next PC that the PC read ports show for the entry before it.
Its first op is at its start PC, or two bytes later when the previous entry's
last instruction ran into it.

A reserved or illegal compressed encoding is delivered with ``dlv_rvc`` set and
``dlv_inst`` holding the 16 bits zero-extended. Its low two bits are not 11,
so the back end decodes it as illegal. Ops after a
faulting op in the same block are not delivered. The front end may continue
with later blocks, which the back end discards when it takes the trap.

Fusion joins two adjacent instructions of one block when both are of the
listed kinds and chain through one register:

* ``lui rd`` then ``addi rd, rd`` or ``addiw rd, rd``,
* ``auipc rd`` then ``jalr`` with ``rs1 = rd``,
* ``slli rd, rs, n`` then ``srli rd, rd, n``.

Either instruction may be compressed, and ``rd`` is never ``x0``. A pair is
never fused across an exception, a page boundary or the end of a block, and
fusion is off while ``CTRL.FUSION`` is 0.

When a redirect target is not a canonical address for the context that comes
with it, the front end delivers one op at that target with cause 12 (cause 1
in bare mode or machine mode), and ``dlv_pc`` carries the full 64-bit target
unchanged. The op has offset 0 in its FTQ entry, and the entry's start PC, as
the PC read ports show it, is the low 50 bits of the target sign-extended. A canonical address has bits 63:38 equal in Sv39, bits 63:47 equal
in Sv48, and bits 63:48 zero in bare and machine mode.

Redirect
~~~~~~~~

One redirect port carries branch mispredictions, traps and every change of
context. There is no ready, and at most one redirect arrives per cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``rd_valid``
     - 1
     - A redirect this cycle.
   * - ``rd_kind``
     - 1
     - 0 mispredict: the op at the pointer and offset stays, and every
       younger op is discarded. 1 flush: that op and every younger op are
       discarded and fetch restarts at the target.
   * - ``rd_ftq_ptr``, ``rd_ftq_offset``
     - 7, 4
     - The op the redirect is for, as it was delivered.
   * - ``rd_target``
     - 64
     - The address to fetch next.
   * - ``rd_taken``
     - 1
     - Mispredict only: the control-flow instruction was taken.
   * - ``rd_fence_i``
     - 1
     - Flush only: invalidate the instruction cache and the micro-op cache.
   * - ``rd_sfence_valid``
     - 1
     - Flush only: an ``sfence.vma``.
   * - ``rd_sfence_addr_valid``, ``rd_sfence_addr``
     - 1, 64
     - The ``sfence.vma`` names a virtual address.
   * - ``rd_sfence_asid_valid``, ``rd_sfence_asid``
     - 1, 16
     - The ``sfence.vma`` names an ASID.
   * - ``rd_priv``
     - 2
     - Privilege of the target: 0 user, 1 supervisor, 3 machine.
   * - ``rd_satp_mode``, ``rd_satp_asid``, ``rd_satp_ppn``
     - 4, 16, 44
     - ``satp`` in force at the target. Mode 0 bare, 8 Sv39, 9 Sv48.
   * - ``rd_pmpcfg``, ``rd_pmpaddr``
     - 16 x 8, 16 x 54
     - The 16 PMP configuration and address registers in force at the
       target.

The context fields are loaded on every redirect, so the back end must drive
the full current context with each one. PMP follows the privileged
architecture: a machine-mode fetch that matches no entry is allowed, and a
supervisor or user fetch that matches no entry is denied. The context never changes without a
redirect. The first fetch after reset runs in machine mode, bare, with every
PMP entry off.

A mispredict may name only a control-flow instruction, or a fused
``auipc``/``jalr`` pair, whose outcome differs from the prediction the back end
read through the PC read ports. A flush may name any delivered op. An instruction that changes what the
front end fetches but commits itself (``fence.i``, ``sfence.vma``, a write of
``satp`` or a PMP register, ``mret``, ``sret``) is followed by a flush of the
next op, with the architectural next PC as the target, in the cycle the
instruction commits or later. A trap is a flush of the trapping op with the
handler's address as the target. Either kind
may name only an op that was delivered, was not discarded by an earlier
redirect and is not yet committed. A redirect may follow the previous one in
the next cycle.

A mispredict on a fused ``auipc``/``jalr`` pair is treated as a mispredict of
the ``jalr`` for training, history and return-stack repair. Commit and flush
still use the pair's first offset.

Commit
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port (per lane)
     - Width
     - Meaning
   * - ``cm_valid``
     - 1
     - The lane retires an op. Valid lanes are contiguous from lane 0.
   * - ``cm_ftq_ptr``, ``cm_ftq_offset``
     - 7, 4
     - The retired op, as it was delivered.

Lanes are in program order, and lane 0 is the oldest. Every delivered op that
no redirect discards must be committed exactly once, in program order. A fused
op commits once, in one lane. An op that a flush redirect names is discarded
and never commits. The mispredicted op of a mispredict redirect commits
normally, in the same cycle as the redirect or later.

The FTQ frees an entry when every op delivered from it has committed, and it
trains the predictors once for that block. Commit has no backpressure.

PC read
~~~~~~~

Four independent ports read the prediction of a live FTQ entry.

.. list-table::
   :header-rows: 1

   * - Port (per port)
     - Dir
     - Width
     - Meaning
   * - ``pcr_ftq_idx``
     - in
     - 6
     - Entry index, in cycle n.
   * - ``pcr_start_pc``
     - out
     - 64
     - Start PC of the entry, in cycle n+1.
   * - ``pcr_taken_valid``
     - out
     - 1
     - The block ends with a predicted-taken control-flow instruction.
   * - ``pcr_taken_offset``
     - out
     - 4
     - Its offset. A branch is predicted taken exactly when its offset equals
       this value and ``pcr_taken_valid`` is 1.
   * - ``pcr_next_pc``
     - out
     - 64
     - The predicted start PC of the next block.

The data in cycle n+1 reflects every redirect up to and including cycle n. The
prediction of an entry is final from the cycle after its first op transfers at
the delivery port, until a redirect names the entry. A mispredict on the entry
replaces the taken offset and next PC with the resolved ones. The data for an
entry that is not live, or whose first op has not transferred, is undefined.

Page walker
~~~~~~~~~~~

The ITLB sends a walk request for a translation it lacks. ID 0 is a demand
walk and ID 1 a prefetch walk. At most one walk per ID is outstanding.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ptw_req_valid``, ``ptw_req_ready``
     - out, in
     - 1, 1
     - Request handshake. Once raised, the request is held until accepted.
   * - ``ptw_req_id``
     - out
     - 1
     - 0 demand, 1 prefetch.
   * - ``ptw_req_vpn``
     - out
     - 36
     - Virtual page number, bits 47:12 of the sign-extended address. In Sv39
       the upper 9 bits repeat address bit 38.
   * - ``ptw_req_mode``
     - out
     - 4
     - 8 Sv39 or 9 Sv48.
   * - ``ptw_req_asid``
     - out
     - 16
     - ASID of the walk.
   * - ``ptw_req_root_ppn``
     - out
     - 44
     - Root page table. The walker must walk from this root, not from the
       current ``satp``.
   * - ``ptw_resp_valid``
     - in
     - 1
     - A response, taken in the same cycle. There is no ready.
   * - ``ptw_resp_id``
     - in
     - 1
     - ID of the request answered.
   * - ``ptw_resp_ppn``
     - in
     - 36
     - PPN of the leaf (physical address bits 47:12). For a superpage the
       low PPN bits are ignored.
   * - ``ptw_resp_level``
     - in
     - 2
     - Page size: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB.
   * - ``ptw_resp_x``, ``ptw_resp_u``
     - in
     - 1, 1
     - The leaf's X and U bits.
   * - ``ptw_resp_g``
     - in
     - 1
     - The mapping is global.
   * - ``ptw_resp_fault``
     - in
     - 2
     - 0 none, 1 page fault, 2 access fault.

The walker checks the page table itself (valid and reserved encodings,
accessed bit, superpage alignment, and the physical address range) and reports
a page fault or access fault. The front end checks X, and U against the
privilege: a fetch needs X, a user fetch needs U set and a supervisor fetch
needs U clear. A failed check gives the op cause 12. A walker page fault gives
cause 12 and an access fault gives cause 1.

Walks are made only in supervisor and user mode with ``satp`` mode Sv39 or
Sv48. A walk is outstanding from the cycle after its request is accepted, and
the walker must not answer it earlier. A response whose ID has no outstanding walk is dropped. After an
``sfence.vma``, responses to walks requested before it are dropped and the
lookup is walked again.

AXI4 read
~~~~~~~~~

The instruction cache reads 64-byte lines from the L2 on a 256-bit AXI4 read
master. The write channels do not exist.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1, 1
     - Address handshake. ARVALID stays high until accepted.
   * - ``axi_arid``
     - out
     - 2
     - MSHR number.
   * - ``axi_araddr``
     - out
     - 48
     - Line address, 64-byte aligned.
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``
     - out
     - 8, 3, 2
     - Always 1 (two beats), 5 (32 bytes), 1 (INCR).
   * - ``axi_arcache``
     - out
     - 4
     - Always 0b1111 (write-back, allocating).
   * - ``axi_arprot``
     - out
     - 3
     - Bit 2 set (instruction), bit 1 clear (secure), bit 0 set unless the
       fetch is in user mode.
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1, 1
     - Data handshake. RREADY is high whenever the block is out of reset.
   * - ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``
     - in
     - 2, 256, 2, 1
     - The first beat carries bytes 0 to 31 of the line.

Beats of different IDs may interleave, and the two beats of one ID arrive in
order. At most four reads are outstanding, one per ID. An SLVERR or DECERR on
either beat leaves the line uninstalled. A demand fetch that needed the line
gets cause 1 on the ops whose bytes lie in it, and a prefetch is dropped. The
PMA execute attribute is checked by the memory system, which must answer a
fetch from a non-executable region with an error.

APB registers
~~~~~~~~~~~~~

A 32-bit APB4 slave with no wait states: ``apb_pready`` is high in every
access phase. Only the word offsets in the register table are mapped, so an
address that is not one of them, unaligned ones included, is unmapped. Reads
of an unmapped address return 0 with ``apb_pslverr`` set.
Writes to an unmapped address or to a read-only register are ignored with
``apb_pslverr`` set. ``apb_pstrb`` selects the bytes written.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
   * - ``apb_paddr``
     - in
     - 12
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1

Registers
---------

Addresses are byte offsets. ``include/lvf_regs.h`` gives the same map for
software.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4C564645
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in bits 15:0.
   * - 0x008
     - ``CTRL``
     - RW
     - 0x000003FF
     - Enables, one bit each: 0 ``UOP_CACHE``, 1 ``PREFETCH``, 2 ``NLP``,
       3 ``UBTB``, 4 ``TAGE``, 5 ``SC``, 6 ``ITTAGE``, 7 ``RAS``,
       8 ``FUSION``, 9 ``LOCAL`` (local history directions). Bits 31:10
       read 0.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``INIT_DONE``: array initialization after reset has finished.
   * - 0x010
     - ``PARITY_ERRORS``
     - RO
     - 0
     - The parity events of both caches, those of
       ``ICACHE_PARITY_ERRORS`` and ``UOP_PARITY_ERRORS`` together, so it
       can add 2 in one cycle. An event is added at the end of its own
       cycle. The count saturates at 0xFFFFFFFF, and ``PERF_CTRL`` does not
       act on it.
   * - 0x014
     - ``PERF_CTRL``
     - RW
     - 0
     - Bit 0 ``FREEZE``: the performance counters hold their values.
       Bit 1 ``CLEAR``: writing 1 sets every performance counter to 0, and
       the bit reads 0. Bits 31:2 read 0.
   * - 0x100 to 0x1C4
     - counters
     - RW
     - 0
     - The 25 performance counters of the next section, two words each.

A ``CTRL`` enable takes effect on predictions, lookups and fusions that start
in the cycle after the write. Disabling a predictor or a cache changes timing
only, never the ops delivered or committed. Lines and entries are kept while a
unit is disabled. Clearing ``FUSION`` stops the fusion of ops fetched after
the write, and micro-op cache lines filled before it keep their fused pairs
until they are invalidated or replaced.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Each performance counter is 64 bits wide. Counter ``k`` has its low word
(``_LO``, bits 31:0) at offset 0x100 + 8k and its high word (``_HI``, bits
63:32) at 0x104 + 8k. The counters are 0 after reset, count
only while ``rst_n`` is high and wrap from 2^64 - 1 to 0. Both words can be
written, so that software can save and restore them. Offsets from 0x1C8 to
0xFFF are unmapped.

An event in cycle t is added to its counter at the end of cycle t+1. A read
whose access phase is in cycle m therefore returns the count of every event
up to and including cycle m-2, and none of cycles m-1 and m. This also
answers a read that meets an increment: the read returns the value before
the increments that land at the end of its own cycle. The first cycle with
``rst_n`` high is the first one counted.

Reading 64 bits
^^^^^^^^^^^^^^^

Read the low word first, then the high word of the same counter. A read of a
``_LO`` word returns bits 31:0 of the count and, in the same cycle, copies
bits 63:32 of that same value into a high-word buffer that remembers the
counter number. A read of a ``_HI`` word returns the buffer when the most
recent ``_LO`` read was of the same counter, and bits 63:32 of the current
count otherwise. Reset empties the buffer, so a ``_HI`` read before any
``_LO`` read returns the current high half. Only a ``_LO`` read changes the
buffer. Writes, other reads, ``FREEZE`` and ``CLEAR`` leave it as it is, so
the two halves come from one cycle whatever happens between the two reads,
unless a ``_LO`` read of another counter comes between them.

Writing a counter
^^^^^^^^^^^^^^^^^

A write of a ``_LO`` or ``_HI`` word in cycle n replaces the bytes of that
word whose ``apb_pstrb`` bit is set, and the increment that lands at the end
of cycle n (the events of cycle n-1) is added to the result as usual. So no
event is lost, and an increment can carry from a written low word into the
high word. For example, writing 0xFFFFFFFF to ``CYCLES_LO`` in cycle n while
``FREEZE`` is 0 gives a low word of 0 and a high word one larger at the end
of cycle n. A write is answered without ``apb_pslverr`` and does not change
the high-word buffer. To restore a counter exactly, set ``FREEZE``, write
both words, and clear ``FREEZE``.

Freeze and clear
^^^^^^^^^^^^^^^^

An event in cycle t is counted only when ``FREEZE`` is 0 in cycle t. A write
of ``PERF_CTRL`` with ``apb_pstrb[0]`` set in cycle n changes ``FREEZE`` from
cycle n+1, so the events of cycle n are counted under the old value. ``CYCLES`` counts the cycles in
which ``FREEZE`` is 0.

A write in cycle n with ``apb_pstrb[0]`` and ``CLEAR`` set makes every counter
0 at the end of cycle n and drops the events of cycles n-1 and n, which have
not been added yet. The counters then count the events from cycle n+1. A read
in cycle n+1 or n+2 returns 0. One write that sets both ``FREEZE`` and
``CLEAR`` leaves every counter at 0 until ``FREEZE`` is written 0 again.
Neither bit acts on ``PARITY_ERRORS`` at 0x010 or on the high-word buffer.

Counter map
^^^^^^^^^^^

The last column says whether a testbench can count the event exactly from
the ports of ``lvf_top`` (delivery, redirect, page walker and AXI), or only
bound it, and with which bound. Every bound below holds for a read in cycle
m when the port events are also taken up to cycle m-2 and counted from the
same reset, with ``FREEZE`` at 0 throughout. After a clear, work started
before it can still produce counted events, so each bound widens: by 64
blocks for ``BLOCKS_PREDICTED`` against the port and for the IFU counters
against ``BLOCKS_PREDICTED`` (the live FTQ entries), by 2 for the overrides
against ``BLOCKS_PREDICTED``, and by four AR transfers and one walk request
for the bounds against those ports. The events of the memory side and the
micro-op cache are given in Event bundles below.

.. list-table::
   :header-rows: 1

   * - k
     - ``_LO`` offset
     - Name
     - Event in cycle t
     - Increment
     - From the ports
   * - 0
     - 0x100
     - ``CYCLES``
     - Every cycle.
     - 1
     - Exact.
   * - 1
     - 0x108
     - ``OPS_DELIVERED``
     - The number of lanes with ``dlv_valid`` high in a cycle in which
       ``dlv_valid[0]`` and ``dlv_ready`` are high. A fused op is one lane
       and counts 1. Ops that a redirect in the same cycle makes the back
       end drop are counted.
     - 0 to 8
     - Exact.
   * - 2
     - 0x110
     - ``BACKEND_STALL_CYCLES``
     - ``dlv_valid[0]`` is high and ``dlv_ready`` is low.
     - 1
     - Exact.
   * - 3
     - 0x118
     - ``EMPTY_CYCLES``
     - ``dlv_ready`` is high and ``dlv_valid[0]`` is low, initialization
       included.
     - 1
     - Exact.
   * - 4
     - 0x120
     - ``BLOCKS_PREDICTED``
     - s1 writes a block into the FTQ and ``bpu_ptr`` advances. Blocks that
       a redirect later removes are counted. An enqueue dropped by a
       redirect or override in its own cycle is not.
     - 1
     - Bound. At least the number of transferred ops whose FTQ pointer
       differs from that of the op transferred before them (the first op
       after reset or clear included), and at most ``CYCLES``. Blocks on a
       wrong path or without ops never reach the port.
   * - 5
     - 0x128
     - ``S2_OVERRIDES``
     - The FTQ takes an s2 override: s2 flags one for a live entry, and no
       back-end redirect, IFU redirect or s3 override is taken in the same
       cycle.
     - 1
     - Bound, at most ``BLOCKS_PREDICTED``. Overrides are internal and only
       change timing.
   * - 6
     - 0x130
     - ``S3_OVERRIDES``
     - The FTQ takes an s3 override: s3 flags one for a live entry, and no
       back-end or IFU redirect is taken in the same cycle.
     - 1
     - Bound, at most ``BLOCKS_PREDICTED``. As for s2.
   * - 7
     - 0x138
     - ``MISPREDICTS``
     - ``rd_valid`` is high with ``rd_kind`` 0.
     - 1
     - Exact.
   * - 8
     - 0x140
     - ``FLUSHES``
     - ``rd_valid`` is high with ``rd_kind`` 1.
     - 1
     - Exact.
   * - 9
     - 0x148
     - ``IFU_FALSE_HITS``
     - The FTQ takes an IFU redirect with reason false hit. It takes an IFU
       redirect in a cycle with ``rd_valid`` low, for an entry already sent
       to fetch.
     - 1
     - Bound. The six IFU counters together are at most
       ``BLOCKS_PREDICTED``, because each taken IFU redirect names a
       distinct enqueued block. IFU redirects are internal and show at the
       ports only as timing.
   * - 10
     - 0x150
     - ``IFU_MISSED_JALS``
     - The same, reason missed jal.
     - 1
     - Bound, as above.
   * - 11
     - 0x158
     - ``IFU_BAD_TARGETS``
     - The same, reason bad target.
     - 1
     - Bound, as above.
   * - 12
     - 0x160
     - ``IFU_MISSED_RETURNS``
     - The same, reason missed return.
     - 1
     - Bound, as above.
   * - 13
     - 0x168
     - ``IFU_CUT_ENDS``
     - The same, reason cut end.
     - 1
     - Bound, as above.
   * - 14
     - 0x170
     - ``IFU_SHORT_LINES``
     - The same, reason short lines.
     - 1
     - Bound, as above.
   * - 15
     - 0x178
     - ``ICACHE_LOOKUPS``
     - ``mem_events.icache_lookup``.
     - 1
     - Bound, at most ``CYCLES``. Replays and lookups of killed requests
       are internal.
   * - 16
     - 0x180
     - ``ICACHE_MISSES``
     - ``mem_events.icache_miss``.
     - 1
     - Bound. At most ``ICACHE_LOOKUPS``, and at least half of the AR
       transfers minus ``PREFETCHES``, because a demand lookup that misses
       starts at most two reads and every demand read is started by one. A
       miss that joins a read in flight starts no read of its own.
   * - 17
     - 0x188
     - ``ITLB_LOOKUPS``
     - ``mem_events.itlb_lookup``, the number of bits set.
     - 0 to 2
     - Bound, at most twice ``CYCLES``. Exact 0 while every fetch runs in
       machine mode or with ``satp`` mode bare. Replays and lookups of
       killed requests are internal.
   * - 18
     - 0x190
     - ``ITLB_MISSES``
     - ``mem_events.itlb_miss``, the number of bits set.
     - 0 to 2
     - Bound. At least the walk requests with ID 0, and at most
       ``ITLB_LOOKUPS``. A request that finds the demand walk busy misses
       again after it. Exact 0 where ``ITLB_LOOKUPS`` is.
   * - 19
     - 0x198
     - ``WALKS``
     - ``mem_events.walk``, a walk request transfer.
     - 1
     - Exact, the cycles with ``ptw_req_valid`` and ``ptw_req_ready`` high.
   * - 20
     - 0x1A0
     - ``UOP_LOOKUPS``
     - ``uop_events.lookup``.
     - 1
     - Bound, at most ``CYCLES``. Exact 0 while ``CTRL.UOP_CACHE`` is 0.
       Lookups of killed blocks are internal.
   * - 21
     - 0x1A8
     - ``UOP_HITS``
     - ``uop_events.hit``.
     - 1
     - Bound, at most ``UOP_LOOKUPS``. Exact 0 where ``UOP_LOOKUPS`` is.
       The delivery port does not show which path supplied an op.
   * - 22
     - 0x1B0
     - ``PREFETCHES``
     - ``mem_events.prefetch``.
     - 1
     - Bound, at most the AR transfers plus 4, because at most four
       MSHRs hold a read that is not yet requested. Exact 0 while
       ``CTRL.PREFETCH`` is 0. An AR transfer does not show whether a
       prefetch or a demand miss started it.
   * - 23
     - 0x1B8
     - ``ICACHE_PARITY_ERRORS``
     - ``mem_events.parity_error``.
     - 1
     - Exact for a testbench that corrupts one way at a time and knows
       whether a lookup found it. Each corrupted way that a lookup finds
       counts once.
   * - 24
     - 0x1C0
     - ``UOP_PARITY_ERRORS``
     - ``uop_events.parity_error``.
     - 1
     - As for ``ICACHE_PARITY_ERRORS``, for micro-op cache lines.

Event bundles
^^^^^^^^^^^^^

The memory side and the micro-op cache report their events to the counters
in the bundles ``lvf_pkg::mem_events_t`` and ``lvf_pkg::uop_events_t``. Each
field is high for exactly one cycle per event, in the cycle given here, and
its unit must not register it later. A lookup completes F2 when it leaves F2
whether it is answered, waits in the request queue or is killed in that
cycle. These are the lookups that touch the cache's replacement state in the
memory-side description. A lookup that ``resp_ready`` holds in F2 completes
once, when it leaves, and one that is killed while held does not complete.
Every replay is a new lookup. Prefetch probes are not lookups.

.. list-table::
   :header-rows: 1

   * - Field
     - Event
   * - ``mem_events.icache_lookup``
     - A demand lookup completes F2 with line 0 translated and allowed (no
       ITLB miss, no translation or PMP exception and no AXI error recorded
       for it), so the cache was consulted. One per lookup, whether the
       window crosses into a second line or not.
   * - ``mem_events.icache_miss``
     - In the same cycle, the same lookup misses in at least one line it
       uses: line 0, or line 1 of a crossing window when line 1 is also
       translated and allowed. A line with a parity error misses. A miss
       that joins an MSHR already in flight, or that waits for a free one,
       counts.
   * - ``mem_events.itlb_lookup[0]``
     - A demand lookup completes F2 while fetches are translated
       (supervisor or user mode with ``satp`` mode Sv39 or Sv48).
   * - ``mem_events.itlb_lookup[1]``
     - In the same cycle, the same lookup's window crosses into the next
       page and line 0 was translated and allowed, so line 1 used the
       second ITLB port.
   * - ``mem_events.itlb_miss[l]``
     - ``itlb_lookup[l]`` is high and the ITLB held no matching entry for
       that page. A line resolved by a walker fault that the request kept is
       a miss.
   * - ``mem_events.walk``
     - A walk request of either ID transfers on the walker port
       (``ptw_req_valid`` and ``ptw_req_ready`` high).
   * - ``mem_events.prefetch``
     - A prefetch probe misses and allocates an MSHR, which starts one AXI
       read. A probe that finds its line in the cache or in flight, or that
       is skipped, is not counted.
   * - ``mem_events.parity_error``
     - In the cycle after a demand lookup completes F2: that lookup
       invalidates, because of a tag or data parity error, at least one way
       that no earlier lookup has invalidated since the way was last filled.
       A lookup counts once however many ways and lines it drops. A second
       lookup that reads the same way before the first one's invalidation
       lands does not count.
   * - ``uop_events.lookup``
     - The micro-op cache decides hit or miss for a fetch block while
       ``CTRL.UOP_CACHE`` is 1. A block looked up again after a kill counts
       again, and so does a lookup killed in that cycle.
   * - ``uop_events.hit``
     - In the same cycle, that lookup hits, so the block's ops are taken
       from the micro-op cache.
   * - ``uop_events.parity_error``
     - In the cycle after a micro-op cache lookup decides: that lookup
       invalidates, because of a parity error, at least one line that no
       earlier lookup has invalidated since the line was last filled. The
       same rule as for the instruction cache.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle, or in flight together
     - Outcome
   * - A redirect and a delivery transfer
     - The ops transferred in the redirect cycle are younger than the redirect
       and the back end drops them. The first op delivered after the
       redirect is at the redirect target.
   * - A redirect and commit lanes
     - Both take effect. The lanes may commit ops older than the redirected
       op, and for a mispredict the redirected op itself.
   * - A back-end redirect, an IFU redirect and an s2 or s3 override
     - The back-end redirect wins and the others are dropped. Without it,
       the IFU redirect wins over the overrides, and s3 wins over s2. None of
       this is visible at the ports except as timing.
   * - A redirect and a PC read of the same entry
     - The read in cycle n returns data that includes the redirect of
       cycle n.
   * - ``fence.i`` and line fills in flight
     - Every instruction cache and micro-op cache line is invalid from the
       cycle after the redirect. Fills still outstanding complete on AXI,
       and their data is dropped. A fetch after the ``fence.i`` reads the
       L2 again.
   * - ``sfence.vma`` and walks in flight
     - Matching ITLB entries are invalid from the cycle after the redirect.
       A response to a walk requested before the ``sfence.vma`` is dropped,
       and the lookup that needs it walks again. Global entries survive an
       ``sfence.vma`` that names an ASID.
   * - ``sfence.vma`` and micro-op cache lines
     - From the cycle after the redirect, no line filled under the named
       ASID from a non-global page is used. One that names an address but
       no ASID, or neither, leaves no line in use.
   * - A redirect with different ``rd_pmpcfg`` or ``rd_pmpaddr`` and
       micro-op cache lines
     - Every line is invalid from the cycle after the redirect, so a fetch
       is checked against the new PMP settings.
   * - A change of ``satp`` and walks in flight
     - Each walk carries its own root and ASID, so a response fills the
       ITLB for the address space that requested it.
   * - A demand fetch and a prefetch of one line
     - One AXI read is made, and both wait for it.
   * - A walker response and an ``sfence.vma`` in one cycle
     - The response is dropped.
   * - Reset and any transfer
     - Reset wins. Transfers in flight are abandoned.
   * - An APB read and a counter increment
     - The read returns the count before the increment of that cycle.
       For the performance counters that is the count of the events up to
       two cycles before the read (Performance counters).

Performance figures
-------------------

The figures below are the requirements' targets. The tests that measure them
are listed in the README with the make target of each.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Ops per cycle, micro-op path, benchmark loop
     - at least 7.2
   * - Ops per cycle, cache path (micro-op cache disabled), benchmark loop
     - at least 5.0
   * - Back-end redirect to first correct-path op at the port, cache hit
     - at most 8 cycles
   * - The same, micro-op cache hit
     - at most 5 cycles
   * - Direction mispredictions after warm-up, periodic and globally
       correlated patterns with periods up to 16
     - under 2%

The benchmark loop has 2,000 4-byte instructions with no compressed
instructions and no fusible pairs. They form 63 segments, 62 of 32
instructions and one of 16, each aligned to 32 bytes. Each segment ends in a
``jal`` to the next segment in a shuffled order, except the last, which ends in
a ``bne`` back to the first while the iteration count is not reached. The
back end never stalls (``dlv_ready`` stays high). The first three iterations
are warm-up. The measured window runs from the first op of iteration 4 to the
last op of iteration 13, and the figure is the number of ops delivered in it
divided by its length in cycles. The loop is placed at several addresses,
including one where it crosses an 8 KiB boundary.

Redirect latency counts the cycles from the cycle in which ``rd_valid`` is high
(cycle 0) to the first cycle in which an op at the redirect target is valid at
the delivery port, with ``dlv_ready`` high and the target's lines already in
the cache.

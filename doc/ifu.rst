Fetch unit and instruction buffer
=================================

The fetch unit (IFU, ``lvf_ifu``) takes fetch blocks from the FTQ in order,
reads their 34-byte windows through the memory side, predecodes and expands
them, fuses adjacent pairs, checks each block against its prediction and
writes the result back to the FTQ. The micro-op cache (``lvf_uop_cache``)
keeps the placed ops of recent blocks and serves a block that hits two cycles
earlier. The kept ops go to the instruction buffer (``lvf_ibuf``), which holds
48 ops and delivers up to eight per cycle from a registered delivery stage.

With no stall, the IFU starts one block per cycle and finishes one block per
cycle, six cycles after it starts it. The instruction buffer takes up to 16
ops per cycle and delivers 8 per cycle when it is fed 8 per cycle.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Stage
     - Job
   * - ``lvf_ifu``
     - F0 to F5
     - block selection, stage registers, kills, redirect fetch, FTQ and
       buffer handshakes
   * - ``lvf_predecode``
     - F3
     - parcels, boundary chains, exceptions per instruction, control-flow
       kinds, direct target offsets, fusible pairs
   * - ``lvf_rvc_expand``
     - F3
     - expansion of one 16-bit parcel, one instance per parcel
   * - ``lvf_fusion``
     - F4
     - boundary chain selection, fusion, lane placement
   * - ``lvf_ifu_check``
     - F5
     - block end, IFU redirect, predecode results, lanes kept
   * - ``lvf_fetch_merge``
     - U3, F5 entry
     - micro-op block view, skip and seq checks, choice of the copy that
       enters F5, ``next_ptr``
   * - ``lvf_uop_cache``
     - U0 to U3, fill
     - micro-op cache arrays, lookup, fill, invalidation, parity, events
   * - ``lvf_ibuf``
     - after F5
     - 48-entry buffer and delivery register
   * - ``lvf_ifu_pkg``
     - all
     - types that travel between the IFU stages

Ports
-----

``lvf_ifu``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous reset, active low
   * - ``cfg``
     - ``cfg_enable_t``, in
     - ``cfg.fusion`` is read by F4, ``cfg.uop_cache`` by the micro-op cache
   * - ``be_redirect``
     - ``be_redirect_t``, in
     - the back-end redirect port, for the context, ``fence.i`` and
       ``sfence.vma`` of the micro-op cache
   * - ``uop_events``
     - ``uop_events_t``, out
     - micro-op cache events
   * - ``ftq``
     - ``lvf_ftq_ifu_if.ifu``
     - fetch request, flush, check read and writeback
   * - ``mem``
     - ``lvf_fetch_mem_if.ifu``
     - window request, response and kill
   * - ``ibuf``
     - ``lvf_ifu_ibuf_if.ifu``
     - enqueue into the buffer

``lvf_ibuf``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous reset, active low
   * - ``ifu``
     - ``lvf_ifu_ibuf_if.ibuf``
     - enqueue from the check stage
   * - ``flush``
     - ``fetch_flush_t``, in
     - the FTQ flush. Only ``valid`` and ``backend`` are read
   * - ``redirect_target``
     - 64, in
     - full target of the back-end redirect, valid in the cycle of a flush
       with ``backend`` set
   * - ``dlv_valid``, ``dlv_ready``
     - 8 out, 1 in
     - delivery handshake
   * - ``dlv_op``
     - 8 x ``fe_op_t``, out
     - delivered ops
   * - ``dlv_pc``
     - 8 x 64, out
     - PC of each lane

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after the start
     - Work
   * - F0
     - 0
     - Select the block and send its window request (``mem.req_*``).
   * - F1, F2
     - 1, 2
     - Memory side. The response arrives in F2 on a hit and is registered
       into F3 at the end of that cycle.
   * - F3
     - 3
     - Decode all 16 parcels as if an instruction started at each, expand
       every compressed parcel, compute both boundary chains, attribute the
       line exceptions and find the fusible pairs.
   * - F4
     - 4
     - Choose the boundary chain from the spill of the block ahead, fuse,
       place the ops in lanes 0 to 15 in order, and add the direct targets.
       The FTQ prediction of the block is read in the cycle it enters F5 and
       registered with it.
   * - F5
     - 5
     - Check the block against its prediction, write it back, raise an IFU
       redirect, and enqueue its ops.

The first op of a block can be valid at the delivery port in cycle 6, when
the buffer was empty. Every stage holds its block while the stage after it is
full, and ``mem.resp_ready`` is low while F3 cannot take a window. A block
that the micro-op cache served is dropped from F3 or F4 as soon as its
pointer is older than ``next_ptr``, and such a stage counts as free.

Block selection
---------------

F0 picks one source per cycle, in this order:

.. list-table::
   :header-rows: 1

   * - Source
     - Condition
     - Request
   * - back-end flush
     - ``flush.valid`` and ``flush.backend``
     - with ``refetch``: entry ``flush.ptr + 1`` at ``flush.target``, no
       request when ``target_fault`` is set. Without ``refetch``: none
   * - IFU redirect
     - F5 raises a redirect for entry ``j`` and there is no back-end flush
     - entry ``j + 1`` at the redirect target
   * - held redirect fetch
     - a redirect fetch that the memory side did not take
     - the held entry and address, until ``mem.req_ready``
   * - FTQ request
     - ``ftq.req_valid``
     - ``req_ptr`` at ``req_start_pc``. ``ftq.req_ready`` follows
       ``mem.req_ready``

The FTQ request is not taken in a cycle with any of the other sources, nor
when it names an entry younger than the entry of an override in the same
cycle. The FTQ must not send the entry that a redirect fetched itself.

Kills
-----

.. list-table::
   :header-rows: 1

   * - Event
     - IFU stages
     - Memory side
     - Buffer
   * - back-end flush (``valid``, ``backend``)
     - all stages (U1 to U3 and the fill included), held redirect fetch,
       spill bit
     - ``kill_all``
     - every entry and the delivery register
   * - IFU redirect for entry ``j``
     - stages holding entries younger than ``j``, spill bit
     - ``kill_valid``, ``kill_ptr`` = ``j``
     - none
   * - override (``valid``, not ``backend``)
     - stages holding entries younger than ``flush.ptr``
     - ``kill_valid``, ``kill_ptr`` = ``flush.ptr``
     - none

A back-end flush drops an IFU redirect of the same cycle, and an IFU redirect
drops an override of the same cycle. The IFU treats every flush without
``backend`` as an override and ignores its ``refetch`` and ``target``. A
response that arrives in the cycle of a kill and belongs to a killed entry is
dropped by the IFU. An override never names an entry older than the one in
F5, because F5 holds only entries whose prediction is final or that follow a
redirect. The checker asserts this.

Predecode
---------

F3 splits the window into 17 parcels. A parcel whose low two bits are 11
starts a 4-byte instruction. Every other parcel is expanded as a compressed
instruction of RV64GC. A reserved or illegal compressed encoding is delivered
with ``inst`` equal to its 16 bits zero-extended and ``is_rvc`` set, so its
low two bits are not 11 and the back end decodes it as illegal.

The boundary chain is a parallel prefix over the parcels. Each parcel maps
"an instruction starts here" and "the second half of one lies here" to
whether an instruction starts on the next parcel, and composing these maps
gives both chains at once: from parcel 0, and from parcel 1 for a block that
skips its first parcel. F4 picks one of them.

.. list-table:: Control-flow kinds
   :header-rows: 1

   * - Kind
     - Instruction
   * - branch
     - ``beq``, ``bne``, ``blt``, ``bge``, ``bltu``, ``bgeu`` and
       ``c.beqz``, ``c.bnez``
   * - jal
     - ``jal``, ``c.j``
   * - jalr
     - ``jalr`` with funct3 0, ``c.jr``, ``c.jalr``
   * - call (flag)
     - jal or jalr with ``rd`` x1 or x5
   * - return (flag)
     - jalr with ``rs1`` x1 or x5, unless ``rd`` equals ``rs1``

The flags follow the link-register hints of the ISA, as the return stack's
table in the branch prediction unit's document gives them. A ``jalr`` that
pops then pushes (``rd`` and ``rs1`` both link registers and different) has
both flags.

The direct target of a branch or jal is the block start plus the offset that
F3 computes (immediate plus twice the parcel number), added in F4.

Exceptions
~~~~~~~~~~

``resp_exc_valid[0]`` covers the bytes in the line that holds the window
start and ``[1]`` the bytes of the next line, which the window reaches when
``vaddr[5:0]`` is above 30. An instruction gets the exception of the line of
its first parcel. A 4-byte instruction whose first half is in a good line and
whose second half is in a failing line gets the second line's cause with
``exc_second_half`` set. A faulting instruction ends its block: it is kept and
the ops after it are dropped. A block that ends at a faulting instruction
raises no IFU redirect.

When a back-end flush carries ``target_fault``, the IFU sends no window
request and inserts a window of faulting bytes for entry ``flush.ptr + 1``
into F3. That block delivers exactly one op at offset 0 with ``exc_valid``,
``exc_cause`` = ``flush.target_cause`` and ``pc_from_redirect`` set, whatever
its prediction, and is written back like any other block.

Fusion and placement
--------------------

F4 fuses an instruction with the next one when both start in the block, the
pair is one of the kinds below, neither instruction has an exception, the pair
does not cross a page, and ``cfg.fusion`` is 1. Either instruction may be
compressed, and ``rd`` is never x0.

.. list-table::
   :header-rows: 1

   * - ``fusion``
     - First
     - Second
   * - 1
     - ``lui rd``
     - ``addi rd, rd`` or ``addiw rd, rd``
   * - 2
     - ``auipc rd``
     - ``jalr`` with ``rs1`` = ``rd``
   * - 3
     - ``slli rd, rs, n``
     - ``srli rd, rd, n``

The fused op uses the offset of its first instruction and carries the second
in ``inst2``, ``raw2`` and ``is_rvc2``. The first instruction of a pair is
never a control-flow instruction, so the predecode results mark an
``auipc``/``jalr`` pair with ``fused_jump`` at the ``auipc`` offset and the
``jalr`` keeps its own control-flow kind. When the block end that F5 finds
falls between the two instructions of a pair, F5 delivers the first one
unfused. The ops are placed in lanes in order, lane 0 first.

Spill and skip
~~~~~~~~~~~~~~

A block spills when its prediction is not taken, its ``fall_through`` is 16
and a 4-byte instruction starts at parcel 15. The next block in FTQ order
skips its first parcel when the block ahead spilled and it starts exactly
32 bytes after it. The spill bit is taken from the block in F5 while it is
there, and otherwise from a register that keeps the bit with the FTQ pointer
of the block that produced it. A back-end or IFU redirect clears the register,
and an override of entry ``N`` clears it only when it was produced by an
entry younger than ``N``. Because the spill depends on the final prediction
of the block ahead, the chain is chosen in F4, where that block sits in F5.
F4 compares its start PC with the sequential PC of the block ahead (in F5,
or the last one to leave it) in that same cycle, so a block ahead that came
from the micro-op cache is seen like any other.

Check stage
-----------

Prediction read
~~~~~~~~~~~~~~~

``ftq.chk_ptr`` names the block in F5 while its registered prediction is not
final, and ``next_ptr`` otherwise, which is the block that enters F5 from F4
or U3. A block enters F5 only in a cycle in which ``chk_ptr`` names it, so
it never registers the prediction of the block ahead. The FTQ must answer in the same cycle.
F5 works from the registered ``chk_pred``, ``chk_written`` and ``chk_final``
and reads them again every cycle until ``chk_final`` is 1.

A block completes in F5 when its registered ``chk_written`` is 1, its
prediction is final and ``ibuf.enq_ready`` is high. The prediction is final
when the registered ``chk_final`` is 1, or when ``chk_final`` is 1 in this
cycle and no override has named the entry since the registered copy was read.
In the second case the registered copy is the final prediction, so the first
block after a redirect completes in F5 in cycle 5 when s3 has passed it in
cycle 4. The first block after a redirect also waits in F5 until s1 has
written its entry.

Every op of a block leaves F5 when the block completes, together with its
writeback, so the back end never sees an op of an entry that has not been
written back. The one exception is the early release of the first op of a
micro-op hit (see Micro-op cache), which is held from the delivery port
until its block completes.

You must keep two rules on the FTQ side for this to hold. Once ``chk_final``
is 1, the prediction of the entry does not change until a redirect names it.
An s2 or s3 result that changes ``taken``, ``taken_offset``,
``fall_through`` or ``next_pc`` of an entry comes with an override flush that
names the entry.

Block end
~~~~~~~~~

The check walks the instructions of the block in order, among those that
start before the prediction's end (at or before ``taken_offset`` when taken,
before ``min(fall_through, 16)`` otherwise). The first instruction that stops
the block ends it, and is kept.

.. list-table::
   :header-rows: 1

   * - First stop, or end
     - Redirect (``wb_reason``)
     - ``wb_taken``, target
     - ``wb_false_hit``
   * - faulting instruction
     - none
     - no redirect
     - 0
   * - ``jal`` not at ``taken_offset``
     - missed jal
     - 1, jal target
     - 0
   * - ``jalr`` with the return flag, not at ``taken_offset``
     - missed return
     - 1, the return stack's top in the entry's snapshot
     - 0
   * - other ``jalr`` not at ``taken_offset``
     - none, the back end resolves it
     - no redirect
     - 0
   * - instruction holding ``taken_offset``, and no control-flow instruction
       starts at that offset
     - false hit
     - 0, PC after it
     - 1
   * - branch or jal at ``taken_offset`` whose target is not ``next_pc``
     - bad target
     - 1, its target
     - 0
   * - control-flow instruction at ``taken_offset`` otherwise
     - none
     - no redirect
     - 0
   * - no stop, not taken, last instruction ends at parcel ``e`` and ``e`` is
       not ``fall_through`` (except ``fall_through`` 16 with ``e`` 17)
     - cut end
     - 0, PC after the last instruction
     - 1
   * - no stop, not taken, ``e`` matches
     - none
     - no redirect
     - 0

The return stack's top comes from the FTQ as ``chk_ras_top``, read with
``chk_pred`` and registered with it. It is the top before the block, which is
the target of any return in it, because a call or return before it in the
block would have ended the block. The ``IFU_RD_SHORT_LINES`` reason is never
raised by this unit.

``wb_offset`` is the offset of the last instruction kept. When that is the
second instruction of a fused pair, it is that instruction's own offset, so
``wb_offset`` plus its length is the end of the kept code. ``wb_op_valid``
marks the offsets of the ops enqueued, a fused op at its first offset only.
``wb_pd`` holds the predecode results of the kept instructions, with
``jal_valid``, ``jal_offset`` and ``jal_target`` set when the last kept
instruction is a jal.

Micro-op cache
--------------

The micro-op cache (``lvf_uop_cache``, in ``rtl/uop``) is the second fetch
path. It keeps the ops of fetch blocks as F4 placed them, so a block that
hits skips predecode, expansion and fusion and reaches F5 in cycle 3 after
its request instead of cycle 5. Every block is still fetched on the cache
path as well. The two copies of a block meet at the entry of F5, which takes
exactly one of them, in FTQ order. The cache path is therefore always there
to fall back on, and the micro-op cache can drop a lookup, a line or a fill
at any point without a refetch.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Capacity
     - 2,048 ops, 256 lines of 8 ops
   * - Organization
     - 32 sets of 8 ways, pseudo-LRU replacement (7-bit tree per set)
   * - Set index
     - block start PC bits 9:5
   * - Lines per block
     - 1, or 2 when the window holds more than 8 ops. Both lines of a block
       sit in the same set.

.. list-table:: Storage
   :header-rows: 1

   * - Array
     - Kind
     - Content
   * - tags
     - SRAM, 32 x (8 x 64) bits, one read and one write port
     - the tag entry of every way of a set
   * - data
     - two SRAM banks of 128 x 1,080 bits, each with one read and one write
       port. Way bit 2 selects the bank and the row is ``{set, way[1:0]}``.
     - 8 ops of one line
   * - valid, G, ASID
     - flops, one per line
     - whether the line is valid, the page's G bit, and the ASID of the
       context that filled it
   * - fill key
     - flops, 8 bits per line
     - a fold of the tag fields other than the ASID, used only by fills
   * - pseudo-LRU
     - flops, 7 bits per set
     - replacement state

.. list-table:: Tag entry
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``pc``
     - 44
     - start PC bits 49:10 and 4:1
   * - ``skip``
     - 1
     - the block skipped its first parcel
   * - ``line``
     - 1
     - line number within the block
   * - ``mode``
     - 2
     - translation in force: 0 off (bare, or machine mode), 1 Sv39, 2 Sv48
   * - ``priv``
     - 2
     - privilege of the fetch
   * - ``start``
     - 5
     - parcel of the line's first op: the skip bit for line 0, line 0's
       ``end`` for line 1
   * - ``end``
     - 5
     - parcel after the line's last op. 17 means the last op spills into the
       next window, which is the line's spill bit. A line 0 with ``end``
       below 16 has a line 1.
   * - ``count``
     - 3
     - number of ops in the line, minus one
   * - parity
     - 1
     - even parity over the other 63 bits

Each op of a line is stored in 135 bits: the expanded instruction, the low
16 bits of the raw instruction, the compressed flag, the fusion kind and the
same three fields of the second instruction of a fused pair, the offset,
the control-flow kind and call and return flags of its first instruction
and of the second instruction of a fused pair, the 22-bit direct target
offset from the block start, and a parity bit. A line holds no exception,
because a block with one is never filled.

The valid, G and ASID bits are flops, so that an ``sfence.vma`` clears the
lines of an ASID in one cycle without reading the tag SRAM.

Fill
~~~~

A block fills the cache when it completes F5 from the cache path and
``CTRL.UOP_CACHE`` is 1, unless one of these holds:

* a line of its window had an exception, or it is a faulting redirect
  target,
* its window crosses a 4 KiB page (start PC bits 11:5 all ones),
* its lookup found every line of the block and missed only because a fill
  wrote the set during the lookup, so that the refill of a block in a tight
  loop cannot spoil the next lookup of the same block again and again,
* a back-end flush arrives before the fill is written.

The fill takes every op of the window as F4 placed it, from the first parcel
(or the second, when the block skipped) to parcel 15, before the check trims
it to the predicted end. Fused pairs are stored fused, as F4 built them, and
are split again in F5 when the block's end falls between them. Ops 0 to 7
form line 0, and ops 8 to 15 form line 1. The tag takes the context in force
(privilege, translation mode and ASID), and G is the G bit of the page that
the memory side reported with the window. It is 1 when translation is off.

The fill is registered at the end of the completion cycle. It then chooses
the way of one line per cycle, line 0 first, and writes that line in the
next cycle from flops, so that the SRAM and flop writes are driven by
registers. A fill that completes while line 1 of the previous one is still
waiting is dropped. The way is chosen from the flops, with the line being
written in the same cycle counted as valid:

1. the valid way of the set whose fill key matches, so that a block never
   has two copies in a set,
2. otherwise the first invalid way,
3. otherwise the pseudo-LRU victim.

Line 1 is placed in the bank that line 0 of the same fill is not in. The
choice above is then made among the four ways of that bank, the pseudo-LRU
victim being taken from the bank's half of the tree, and a valid way with the
same fill key in the other bank is invalidated by the same write. The fill
sets the line's valid, G, ASID and fill key, and touches the way in the
pseudo-LRU state. A back-end redirect in the cycle of a line write blocks
that write and drops the rest of the fill, so a ``fence.i`` or
``sfence.vma`` never meets a line written in its own cycle.

Lookup
~~~~~~

A lookup starts with every window request that the memory side accepts while
``CTRL.UOP_CACHE`` is 1, except the fetch that an IFU redirect starts, whose
late target is kept off the SRAM address. A lookup that U1 cannot take
(because U3 waits for a cache-path block ahead of it) waits in a one-entry
skid register and reads the tags when U1 frees, and F0 holds the FTQ request
and a held redirect fetch while that register is full, so that no hot block
is pushed to the cache path and the hold comes from a flop. A back-end flush
empties U1 and the skid register, so its fetch is never held and is looked
up at once.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after the request
     - Work
   * - U0
     - 0
     - Tag SRAM read of the set, beside the window request.
   * - U1
     - 1
     - Compare the 8 ways for line 0 and line 1, each with skip 0 and 1,
       and check the parity of every valid way. Read line 0 and line 1 from
       their data banks.
   * - U2
     - 2
     - Register both lines.
   * - U3
     - 3
     - Check the data parity, build the F5 view of the block (lanes,
       per-parcel classes, direct targets) and decide.

A way matches when it is valid, was not written by a fill in the cycle of
the tag read, and its ``pc``, ``line``, ``skip``, ``mode`` and ``priv`` equal
the block's, with G set or its ASID equal to the current one. The skip that
the block needs is known only in F4 or U3, so U1 picks skip 0 when it
matches and skip 1 otherwise.

The lookup finds the block when line 0 matches and, if its ``end`` is below
16, line 1 matches with the same skip, its ``start`` equals line 0's
``end`` and it sits in the other bank, and no valid way of the set has a tag
parity error. The ``start`` check keeps a line 1 from one fill from joining
a line 0 from another (for example one filled with other fusion settings, or
a fill cut short by a flush). Both lines hold every op of the window, so a found block
reaches the block's predicted end whatever the prediction is or becomes. A
block with line 0 but not line 1 is a miss, and the cache path serves it.

A fill that writes the set of a lookup after its tag read and before its last
data read makes the lookup a miss.

Hit rule and merge
~~~~~~~~~~~~~~~~~~

F5 keeps the pointer of the next block it must take (``next_ptr``). It is
set to ``flush.ptr + 1`` by a back-end flush and advances when a block
enters F5. A block in F4 or U3 may enter only when its pointer equals
``next_ptr`` and F5 is empty, or holds a final block that is written and
completes because the buffer has room. ``chk_ptr`` then names the entering
block, and no FTQ answer of that cycle is needed to decide the entry. A copy
whose pointer is older than ``next_ptr`` was served by the other path and is
dropped, which frees its stage at once, and F4 also empties when U3's copy
of its block enters.

U3 decides the lookup in the cycle its block leaves:

.. list-table::
   :header-rows: 1

   * - U3 block
     - Decision
     - Result
   * - not found in U1, or older than ``next_ptr``
     - miss, at once
     - dropped, the cache path serves it
   * - found, its pointer is ``next_ptr``, F5 can take it, a data parity
     error in one of its ops
     - miss
     - dropped, its lines invalidated
   * - the same, and the line's ``skip`` differs from the skip that the
     block ahead hands on
     - miss
     - dropped
   * - the same, otherwise
     - hit
     - enters F5, and its cache-path copy is dropped when it arrives
   * - found, but not yet its turn
     - none
     - waits in U3, and U1 and U2 wait behind it

The skip is worked out exactly as in F4: the block ahead is in F5, and its
spill bit (from its final prediction) and start PC decide, or it has left F5
and the spill register decides. Both F4 and U3 compare their start PC with
the sequential PC of the block ahead in the cycle they enter F5. The hit
therefore passes through the same check, writeback, IFU redirect and spill
logic as a cache-path block, and the spill bit of every block reaches the
next one whichever path serves either.

When both copies of ``next_ptr`` are ready in one cycle, U3's is taken.

The F5 data registers capture the candidate whenever it has its turn. Only
the valid bit and ``next_ptr`` wait for the kills of the cycle (a back-end
flush, an IFU redirect or an override), which arrive late, so a killed
candidate leaves its data in an empty F5.

Early release
~~~~~~~~~~~~~

The first block after a back-end redirect cannot complete F5 before cycle 5,
because its prediction is final only from cycle 5. So that a hit reaches the
delivery port in cycle 5, F5 releases the first op of a block early when all
of these hold in one cycle:

* the block came from U3 and its prediction is not final yet,
* ``f5_written`` is 1, so s1 wrote the entry at least two cycles before and
  s3 writes it in this cycle at the latest,
* it did not skip its first parcel, and its lane 0 op is not fused,
* the instruction buffer and the delivery register are empty, and no
  back-end flush arrives.

The op at the block's first parcel belongs to the block whatever s2 or s3
decide, because every prediction keeps the first instruction of a block that
starts on its first parcel, and an unfused op cannot be split. It is
enqueued alone. When the block completes, the remaining kept ops are
enqueued shifted down by one lane, and the writeback is made as usual.

``f5_written`` comes from ``chk_written``, which describes only the
allocation that s1 has written, so no release happens while a full FTQ holds
the write of the block's entry.

Two checks keep this safe:

* The released op is not valid at the delivery port before the cycle in
  which its block completes. The release condition makes s3 write the entry
  by the release cycle, so the block completes in the next cycle unless an
  override names it in a cycle in which ``chk_final`` is still 0. The IFU
  registers exactly that condition as ``dlv_hold``, which keeps
  ``dlv_valid`` low in the next cycle. The buffer held nothing else, so the
  hold never removes a bundle already shown, and the delivery port is
  still driven from flops. In the normal case the hold is not raised. When
  s3 overrides the block in the release cycle, F5 reads the new prediction
  and completes one cycle later, and the op waits with it. So the back end
  never names an op whose entry has not been written back, and the
  prediction it reads for the op is final.
* At completion, the check keeps the first parcel and does not split lane 0.
  A prediction can never end the block before an op that was released, so
  the second form of the stale fall-through case (ops delivered twice)
  cannot occur. The checker asserts both.

Invalidation
~~~~~~~~~~~~

The invalidation is registered and lands on the flops at the end of the cycle
after the back-end redirect. U1 applies it in that cycle to the ways it
reads, so a lookup started in the redirect cycle already sees it.

.. list-table::
   :header-rows: 1

   * - Redirect
     - Lines cleared
   * - ``rd_fence_i``
     - every line
   * - ``sfence.vma`` with ASID, without address
     - valid lines with G clear and that ASID
   * - ``sfence.vma`` with ASID and address
     - the same. The address is not compared, because a line does not
       record its page size.
   * - ``sfence.vma`` with address, without ASID
     - every line
   * - ``sfence.vma`` with neither
     - every line
   * - any redirect whose ``rd_pmpcfg`` or ``rd_pmpaddr`` differ from the
       context in force
     - every line, because lines are not checked against PMP when they hit

Every back-end flush also drops the fill in flight and every lookup in U0
to U3. A reset clears the valid, G, ASID and fill key flops and the
pseudo-LRU state, and the SRAMs are not walked, so the micro-op cache adds
nothing to the initialization time. A tag or data word that was never
written is never compared, because its valid bit is 0.

Parity
~~~~~~

U1 checks the parity of the tag entry of every valid way, and U3 the parity
of every op of the lines it found. A block with an error is a miss, and the
cache path serves it. When U3 decides such a lookup, it invalidates the ways
whose tag was bad, or both lines of the block for a data error, at the end
of the next cycle, and if one of them was still valid and not already being
dropped it raises ``uop_events.parity_error`` in the next cycle. A fill
write into the same way in that cycle wins over the invalidation. The
pseudo-LRU touches of a hit are also made in the cycle after the decision.

Enable
~~~~~~

``cfg.uop_cache`` is read by U0 and by the fill. When it is 0, no lookup
starts, no fill is written, and U1 to U3 are emptied in that cycle, so the
blocks in them are served by the cache path. Lines are kept, and
invalidations apply while the cache is disabled.

Events
~~~~~~

``uop_events`` follows the event bundle of the interface specification.
``lookup`` is high in the cycle in which U3 decides a block while
``cfg.uop_cache`` is 1, ``hit`` in the same cycle when the block enters F5
from U3, and ``parity_error`` in the cycle after a decision that invalidated
a valid line for a parity error. A lookup that a kill or the enable removes
before U3 decides it is not counted, and one that a kill removes in the cycle
U3 decides it counts without a hit. ``lvf_top`` drives them to the
performance counters as ``uop_events``.

Redirect latency
~~~~~~~~~~~~~~~~

Cycle 0 is the cycle of the back-end redirect, with the target's lines in
both caches.

.. list-table::
   :header-rows: 1

   * - Cycle
     - BPU and FTQ
     - Micro-op hit
     - Cache path
   * - 0
     - flush with the target
     - U0: tag read
     - F0: window request
   * - 1
     - restart, s0
     - U1: compare, data read of both lines
     - F1
   * - 2
     - s1 writes the entry
     - U2: lines registered
     - F2: response
   * - 3
     - s2
     - U3: decide, enter F5, ``chk_written`` 1
     - F3
   * - 4
     - s3 writes the entry
     - F5: early release of the first op into the delivery register
     - F4
   * - 5
     - the entry is final
     - first op valid at the port, F5 completes and writes back
     - F5 completes
   * - 6
     -
     - the other ops of the block at the port
     - first op valid at the port

A hit therefore takes 5 cycles and the cache path 6. Without the early
release, a hit would take 6 cycles too, because a block can leave F5 only
once its prediction is final, which is cycle 5. A hit that s3 overrides in
cycle 4 takes 6, because the entry's prediction really changes in that
cycle. A hit whose first op is a fused pair also takes 6, because the pair
cannot be released fused while a stale prediction could still end the block
between its instructions, and releasing its first instruction unfused would
deliver a fusible pair unfused. A miss is served by the cache path in 6
cycles.

On the benchmark loop, every block is one line and hits after the first
iteration, so the micro-op path enters one block per cycle into F5 and the
buffer delivers 8 ops per cycle.

Instruction buffer
------------------

The buffer holds 48 ops as 16 banks of 3 rows, and entry ``e`` sits in bank
``e mod 16``. An enqueue writes all 16 lanes into the 16 entries from the
write pointer and moves the pointer by the number of lanes in ``enq_mask``.
The mask must run from lane 0 and may be empty. ``enq_ready`` is high while at
most 32 entries are held, so the 16 entries are always free. The IFU raises
``enq_valid`` only while ``enq_ready`` is high.

The ops of a block reach the buffer in one enqueue, except that the first op
of an early release comes one or more cycles before the others. The buffer
reports ``empty`` (no entry held and the delivery register empty), and the
IFU drives ``dlv_hold``, which keeps every ``dlv_valid`` lane low and stops
the delivery register from loading while it is high. The IFU raises
``dlv_hold`` only while the buffer holds the released op alone.

The delivery register holds up to eight ops, valid from lane 0. When it is
empty or its bundle transfers, it loads the next eight ops of the buffer. If
the buffer holds fewer than eight, it takes the rest from the enqueue of the
same cycle, so an op can pass from F5 to the delivery register in one cycle.
While ``dlv_valid[0]`` is high and ``dlv_ready`` is low, the bundle does not
change.

``dlv_pc`` of an op is its 50-bit PC sign-extended to 64 bits, or the
register loaded with ``redirect_target`` by the last back-end flush when the
op has ``pc_from_redirect`` set. A back-end flush empties the buffer and the
delivery register in the next cycle and drops an enqueue of its own cycle. An
IFU redirect or an override leaves the buffer alone.

Reset
-----

While ``rst_n`` is low, ``ftq.req_ready``, ``ftq.wb_valid``,
``mem.req_valid``, ``mem.resp_ready``, ``ibuf.enq_valid`` and ``dlv_valid``
are low, and ``ibuf.enq_ready`` is low. Every stage valid bit, the held
redirect fetch, the spill bit, ``next_ptr`` (to entry 0), the early release
state, the micro-op stages, the fill, the micro-op cache's valid, G, ASID,
fill key and pseudo-LRU flops, the buffer pointers and count, and the delivery
valid bits are reset. The IFU takes an FTQ request in the first cycle after
reset, and the micro-op cache can look it up.

Checkers
--------

``lvf_ifu_checker``, ``lvf_ibuf_checker`` and ``lvf_uop_checker`` are bound
by ``lvf_ifu_bind.sv`` and listed in ``rtl/chk/ifu_chk.f``.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``a_req_in_order``
     - FTQ requests come in order, after the entry each redirect fetched
   * - ``a_f3_in_order``, ``a_f5_in_order``
     - windows enter F3 and blocks enter F5 in FTQ order between redirects
   * - ``a_wb_in_order``, ``a_wb_once``
     - one writeback per entry, in order, between back-end flushes
   * - ``a_wb_written``
     - a writeback only after ``chk_written``
   * - ``a_wb_killed_dropped``
     - a back-end flush in a writeback cycle names that entry or an older one
   * - ``a_override_behind_check``
     - an override never names an entry older than the one in F5
   * - ``a_backend_fetch``, ``a_ifu_fetch``
     - the redirect fetch goes out in the redirect cycle when the memory side
       is ready
   * - ``a_no_request_in_flush``, ``a_backend_kill``
     - no FTQ request in a redirect cycle, ``kill_all`` on a back-end flush
   * - ``a_enq_ready``, ``a_enq_from_check``
     - enqueue only with ``enq_ready``, and only ops of the F5 entry
   * - ``a_quiet_in_reset``
     - no handshake signal high in reset
   * - ``a_count_limit``, ``a_push_fits``, ``a_ready_room``
     - at most 48 ops held, and no push past that
   * - ``a_push_from_lane_zero``
     - ``enq_mask`` runs from lane 0
   * - ``a_lanes_contiguous``, ``a_hold_while_stalled``
     - delivery lanes valid from lane 0, bundle stable while not ready
   * - ``a_flush_empties``, ``a_delivery_order``
     - a back-end flush empties the buffer, delivered ops are in FTQ order
   * - ``a_pc_from_port``
     - ``dlv_pc`` is the sign-extended PC unless ``pc_from_redirect`` is set
   * - ``a_merge_next``, ``a_merge_one_copy``
     - a block enters F5 only at ``next_ptr`` and while ``chk_ptr`` names it,
       and never from F4 and U3 at once
   * - ``a_early_conditions``, ``a_early_kept``
     - an early release meets its conditions, and its op is kept unsplit at
       completion
   * - ``a_early_completes``
     - a block with a released op completes, or is flushed, within two
       cycles of the release
   * - ``a_early_held``, ``a_hold_alone``
     - ``dlv_hold`` is high only while the released block waits and the
       buffer holds its op alone, and a released op is not valid at the port
       in a cycle in which its block does not complete
   * - ``a_uop_one_match``
     - at most one valid way of a set matches a lookup for each line and
       skip
   * - ``a_uop_fill_key_unique``
     - no two valid ways of a set share a fill key
   * - ``a_uop_events``, ``a_uop_hit_decides``,
       ``a_uop_parity_after_decision``
     - ``hit`` only with ``lookup`` for a found block, no event while
       ``cfg.uop_cache`` is 0, and ``parity_error`` only in the cycle after a
       decision
   * - ``a_uop_no_hit_after_clear``
     - the cycle after a ``fence.i`` every line is invalid, and after an
       ``sfence.vma`` with an ASID no valid non-global line has that ASID

Limitations
-----------

* Every block is fetched on the cache path as well, so an instruction cache
  miss on a block that the micro-op cache serves still holds the memory
  side until its fill returns, and the lookups that depend on the memory
  side accepting a request wait with it.
* The fetch that an IFU redirect starts is not looked up, and U1 picks skip
  0 when both skip forms of a start PC are cached, so such blocks take the
  cache path.
* The FTQ must not drive ``flush.backend`` from the writeback of the same
  cycle. The IFU does not gate its writeback with the flush, to keep the
  path from the writeback to the FTQ flush free of a loop, and relies on the
  FTQ to drop a writeback that a back-end flush kills.

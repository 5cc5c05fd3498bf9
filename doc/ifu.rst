Fetch unit and instruction buffer
=================================

The fetch unit (IFU, ``lvf_ifu``) takes fetch blocks from the FTQ in order,
reads their 34-byte windows through the memory side, predecodes and expands
them, fuses adjacent pairs, checks each block against its prediction and
writes the result back to the FTQ. The kept ops go to the instruction buffer
(``lvf_ibuf``), which holds 48 ops and delivers up to eight per cycle from a
registered delivery stage.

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
     - only ``cfg.fusion`` is read, by F4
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
       The FTQ prediction of the block is read here and registered into F5.
   * - F5
     - 5
     - Check the block against its prediction, write it back, raise an IFU
       redirect, and enqueue its ops.

The first op of a block can be valid at the delivery port in cycle 6, when
the buffer was empty. Every stage holds its block while the stage after it is
full, and ``mem.resp_ready`` is low while F3 cannot take a window.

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
     - all stages, held redirect fetch, spill bit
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

Check stage
-----------

Prediction read
~~~~~~~~~~~~~~~

``ftq.chk_ptr`` names the block in F4, or the block in F5 while its
registered prediction is not final. The FTQ must answer in the same cycle.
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
written back. The ops are not released before the prediction is final.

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

Instruction buffer
------------------

The buffer holds 48 ops as 16 banks of 3 rows, and entry ``e`` sits in bank
``e mod 16``. An enqueue writes all 16 lanes into the 16 entries from the
write pointer and moves the pointer by the number of lanes in ``enq_mask``.
The mask must run from lane 0 and may be empty. ``enq_ready`` is high while at
most 32 entries are held, so the 16 entries are always free. The IFU raises
``enq_valid`` only while ``enq_ready`` is high.

The ops of a block reach the buffer in one enqueue.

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
redirect fetch, the spill bit, the buffer pointers and count, and the delivery
valid bits are reset. The IFU takes an FTQ request in the first cycle after
reset.

Checkers
--------

``lvf_ifu_checker`` and ``lvf_ibuf_checker`` are bound by
``lvf_ifu_bind.sv`` and listed in ``rtl/chk/ifu_chk.f``.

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

Limitations
-----------

* The micro-op path and its merge into F5 are not part of ``lvf_ifu``, so the
  spill bit of a block served by the micro-op cache does not reach it.
* The FTQ must not drive ``flush.backend`` from the writeback of the same
  cycle. The IFU does not gate its writeback with the flush, to keep the
  path from the writeback to the FTQ flush free of a loop, and relies on the
  FTQ to drop a writeback that a back-end flush kills.

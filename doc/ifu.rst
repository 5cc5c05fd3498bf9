Fetch unit and instruction buffer
=================================

The fetch unit (IFU, ``lvf_ifu``) fetches, predecodes, fuses, checks and
writes back the FTQ's blocks in order, one per cycle.
The micro-op cache (``lvf_uop_cache``) serves recent blocks two cycles
earlier. The 48-op instruction buffer (``lvf_ibuf``) delivers up to eight ops
per cycle.

Ports
-----

Both also have ``clk`` and ``rst_n``.

===================================== ========================== ==============================================
``lvf_ifu`` port                      Type                       Use
===================================== ========================== ==============================================
``cfg``                               ``cfg_enable_t``           ``fusion`` read by F4, ``uop_cache``
``be_redirect``                       ``be_redirect_t``          context, ``fence.i``, ``sfence.vma``
``s3_valid``, ``s3_ptr``, ``s3_pred`` 1, ``ftq_ptr_t``,          the BPU's s3 result
                                      ``block_pred_t``
``uop_events`` (out)                  ``uop_events_t``           micro-op cache events
``ftq``                               ``lvf_ftq_ifu_if.ifu``     request, flush, check read, writeback
``mem``                               ``lvf_fetch_mem_if.ifu``   window request, response, kill
``ibuf``                              ``lvf_ifu_ibuf_if.ifu``    enqueue
**lvf_ibuf port**
``ifu``                               ``lvf_ifu_ibuf_if.ibuf``   enqueue
``flush``                             ``fetch_flush_t``          FTQ flush, ``valid`` and ``backend``
``redirect_target``                   64                         back-end target, with its flush
``dlv_valid``, ``dlv_ready``          8 out, 1 in                delivery handshake
``dlv_op``, ``dlv_pc``                8 x ``fe_op_t``, 8 x 64    ops and PCs
===================================== ========================== ==============================================

Pipeline
--------

======== ====== ================================== ======================================================
Stage    Cycle  Module                             Work
======== ====== ================================== ======================================================
F0       0      ``lvf_ifu``,                       select the block, send ``mem.req_*``
                ``lvf_ifu_request``
F1, F2   1, 2   memory side                        response in F2 on a hit
F3       3      ``lvf_ifu_decode``,                predecode, expansion, line exceptions, fusible pairs
                ``lvf_predecode``,
                ``lvf_rvc_expand``
F4       4      ``lvf_ifu_decode``,                choose the chain, fuse, place ops in lanes 0 to 15,
                ``lvf_fusion``                     add direct targets
F5       5      ``lvf_ifu_check``,                 check, enqueue, register the writeback
                ``lvf_ifu_enqueue``,
                ``lvf_fetch_merge``
W        6      ``lvf_ifu``                        writeback to the FTQ, IFU redirect
======== ====== ================================== ======================================================

With an empty buffer, the first op can reach the delivery port in cycle 6.
The writeback leaves F5 through a register, so the FTQ takes it in the cycle
after the block completes, and an IFU redirect acts in that cycle in the IFU
and in the FTQ alike. No output of the IFU waits for the check.
``mem.resp_ready`` is low while F3 is full. A block in F3 or F4 older than
``next_ptr`` was served by the micro-op cache and is dropped at once.

Block selection
---------------

F0 takes the first of these sources:

======================================== ==========================================================
Source                                   Request
======================================== ==========================================================
back-end flush (``backend``)             entry ``flush.ptr + 1`` at ``flush.target`` when
                                         ``refetch`` is set and ``target_fault`` clear
IFU redirect of entry ``j``              entry ``j + 1`` at the registered target
oldest waiting request                   its FTQ pointer and start PC
FTQ request (``ftq.req_valid``)          ``req_ptr`` at ``req_start_pc``
======================================== ==========================================================

The FTQ's requests pass through a two-entry request buffer
(``lvf_ifu_request``). An FTQ request goes straight to the memory side when
the buffer is empty, ``mem.req_ready`` is high and the micro-op cache can
take its lookup, and waits in the buffer otherwise. Waiting requests leave in
FTQ order ahead of the FTQ's own, and wait while the micro-op cache's lookup
skid register is full. ``ftq.req_ready`` is high while the buffer's last
entry is free and the cycle has no back-end flush, no IFU redirect and no
override older than the request. It comes from flops and the FTQ's flush,
never from the memory side, so the FTQ's pointer update does not wait on the
memory side's kill compares. A back-end flush and an IFU redirect empty the
buffer, because every request in it is younger than the redirected entry.
An override never removes a waiting request. The FTQ offers entry ``e + 1``
at the earliest in the cycle of ``e``'s s3 result, the last that can
override ``e``, and the request is refused in that cycle if it does. The
request checker asserts this (``a_request_override_older``) and that every
request taken from the FTQ is sent once, in order (``a_request_once``). A
request that waited reaches the memory side one or more cycles after the FTQ
sent it, which costs no throughput, as the FTQ runs ahead of fetch.

A redirect's target fetch is never held, because the memory side and the
micro-op cache take it in the redirect cycle. A back-end flush's ``kill_all``
empties both. An IFU redirect of entry ``j`` comes after ``j`` entered F5, so
every request and lookup of ``j`` and older was answered or served, and the
younger ones that its kill removes do not count against ``mem.req_ready`` or
the skid register. The IFU checker asserts that both fetches are taken in
their cycle (``a_backend_fetch``, ``a_ifu_fetch``), and ``top_fetch_hold``
checks it at the memory-side port.

Kills
-----

==================== ======================================== ================================== =============
Event                IFU stages                               Memory side                        Instruction
                                                                                                 buffer
==================== ======================================== ================================== =============
back-end flush       all, with U1 to U3, the skid register,   ``kill_all``                       emptied
                     the request buffer, the fill and the
                     spill bit
IFU redirect ``j``   entries younger than ``j``, the request  ``kill_ptr`` = ``j``               kept
                     buffer, the block in F5 and the spill
                     bit
override             entries younger than ``flush.ptr``       ``kill_ptr`` = ``flush.ptr``       kept
==================== ======================================== ================================== =============

A back-end flush drops a same-cycle IFU redirect, which drops a same-cycle
override. A flush without ``backend`` is an override, and its ``refetch`` and
``target`` are ignored. A killed entry's response in the kill cycle is
dropped.

An IFU redirect acts one cycle after the check stage decides it. Blocks
younger than ``j`` may move on in that cycle, as after any late kill. The
redirect then kills every stage behind the writeback register, F5 included,
and sets ``next_ptr`` back to ``j + 1``.

Predecode
---------

F3 splits the window into 17 parcels, expands compressed instructions and
finds the boundaries from parcel 0 and, for a skipping block, from parcel 1.

F3 marks branches, jal (``jal``, ``c.j``) and jalr (``jalr`` with funct3 0,
``c.jr``, ``c.jalr``). The call and return flags follow the branch prediction
unit's document, Calls and returns. A direct target is the block start plus the
immediate plus twice the parcel number, added in F4.

Exceptions
~~~~~~~~~~

``resp_exc_valid[0]`` covers the line of the window start and ``[1]`` the next
line, reached when ``vaddr[5:0]`` is above 30. An instruction takes the
exception of its first parcel's line, or, with ``exc_second_half``, of its
second half's line. A faulting instruction is kept and ends its block.

On a back-end flush with ``target_fault``, F3 gets a faulting window for entry
``flush.ptr + 1``, which delivers exactly one op at offset 0 with
``exc_valid``, ``exc_cause`` = ``flush.target_cause`` and
``pc_from_redirect``.

Fusion and placement
--------------------

With ``cfg.fusion`` 1, F4 fuses an instruction with the next when both start in
the block, the pair is of a kind in the interface specification (Delivery),
neither has an exception and the pair does not cross a page. F4 fuses before
the prediction is final, and the check stage moves a block's end past a pair
that straddles it (Block end). The fused op takes the first offset and carries
the second instruction. An ``auipc``/``jalr`` pair is marked with
``fused_jump`` at the ``auipc`` offset, and the ``jalr`` keeps its kind. Ops
are placed from lane 0.

Spill and skip
~~~~~~~~~~~~~~

A block spills when it is predicted not taken, its ``fall_through`` is 16 and
a 4-byte instruction starts at parcel 15. The next block skips its first
parcel when the block ahead spilled and it starts 32 bytes after it. F4
decides while the block ahead is in F5, from its final prediction, or later
from a register that keeps its spill bit and sequential PC with its FTQ
pointer. A back-end or IFU redirect clears the register, and an override of
entry ``N`` only when a younger entry wrote it.

Check stage
-----------

Prediction read
~~~~~~~~~~~~~~~

``ftq.chk_ptr`` names the F5 block until its registered prediction is final,
and then ``next_ptr``, the only block that may enter F5. F5 registers
``chk_pred``, ``chk_written`` and ``chk_final`` every cycle until
``chk_final`` is 1. When ``s3_valid`` and ``s3_ptr`` name the F5 block, it
registers ``s3_pred`` instead, which counts as read after every override of
the entry. ``s3_pred`` reaches the register through one multiplexer, because
it arrives late in the cycle from the BPU.

A block completes when its registered ``chk_written`` is 1, its prediction is
final and ``ibuf.enq_ready`` is high, and no IFU redirect acts in the cycle.
The prediction is final when the
registered ``chk_final`` is 1, or ``chk_final`` is 1 now and no override has
named the entry since the registered copy was read. Its ops leave F5 in the
completion cycle unless released early, and its writeback is registered in
that cycle unless a back-end flush arrives.

The FTQ must not change a prediction after ``chk_final`` until a redirect, and
must send an override flush with every s2 or s3 result that changes ``taken``,
``taken_offset``, ``fall_through`` or ``next_pc``.

Block end
~~~~~~~~~

The check walks the instructions that start before the predicted end (at or
before ``taken_offset`` when taken, before ``min(fall_through, 16)``
otherwise), and the first stop ends the block and is kept. A fused pair is one
op, within the end when its first instruction is, and the first op of a block
that does not skip is always kept. A pair's ``jalr`` that starts at or past
the predicted end is no stop, so a not-taken block whose end falls inside a
pair takes the cut end after the pair, and the next entry starts after it. The
IFU checker asserts that without an IFU redirect the second instruction of
every kept pair starts before the predicted end (``a_pair_in_block``).

========================================================= ============== ======================== ================
First stop, or end                                        ``wb_reason``  ``wb_taken``, target     ``wb_false_hit``
========================================================= ============== ======================== ================
faulting instruction                                      no redirect                             0
``jal`` not at ``taken_offset``                           missed jal     1, jal target            0
return before the end, not at ``taken_offset``            missed return  1, ``chk_ras_top``       0
other ``jalr`` before the end, not at ``taken_offset``    no redirect                             0
``taken_offset`` on a pair's first instruction            false hit      0, after the pair        1
``taken_offset`` on a non-cfi                             false hit      0, after it              1
branch or jal at ``taken_offset``, target not ``next_pc`` bad target     1, its target            0
other cfi at ``taken_offset``                             no redirect                             0
not taken, end parcel ``e`` not ``fall_through``          cut end        0, after the last        1
========================================================= ============== ======================== ================

An end parcel ``e`` of 17 matches a ``fall_through`` of 16. This unit never
raises ``IFU_RD_SHORT_LINES``. ``wb_offset`` is the last kept instruction's
offset. ``wb_op_valid`` marks the offsets of the enqueued ops, a fused op at
its first offset. ``wb_pd`` holds the kept instructions' predecode results,
with ``jal_valid``, ``jal_offset`` and ``jal_target`` set when the last one is
a jal.

IFU redirect timing
~~~~~~~~~~~~~~~~~~~

Cycle 0 is the cycle in which the check stage completes the block and decides
the redirect. In cycle 1 the writeback register presents it to the FTQ, and
the IFU kills the younger blocks and sends the target fetch with its micro-op
lookup. The FTQ restarts the BPU in cycle 2. Before the writeback was
registered, all of this happened in cycle 0 and the restart in cycle 1.

The monitor ``lvf_tb_ifu_redirect`` follows every IFU redirect of a jump chain
whose every jump is found by the check stage. It counts cycles from cycle 0 to
the BPU restart for the redirected entry, and to the first cycle in which the
target op of entry ``j + 1`` is valid at the delivery port. The earlier column
comes from the same test run on the RTL before the writeback register.

================================= ====================== ====================== =========================================
Figure                            Before                 Now                    Make target
================================= ====================== ====================== =========================================
BPU restart                       cycle 1, every one of  cycle 2, every one of  ``make test-top_ifu_redirect_timing``
                                  2,056 redirects        2,053 redirects
first target op, cache hit        cycle 6 (525 of        cycle 7 (173 of        ``make test-top_ifu_redirect_timing``
                                  2,054)                 2,051)
first target op, cache hit,       cycle 6 (524 of        cycle 7 (175 of        ``make test-top_ifu_redirect_timing_cache_path``
micro-op cache disabled           2,053)                 2,051)
================================= ====================== ====================== =========================================

The other redirects of the chain wait for line fills from the L2 model. The
earlier column was measured before the chain's windows were made to cross a
line, so only its cycle counts compare with the later one. A
micro-op hit on an IFU redirect's target was not reached by this program, so
its timing was not measured. Its lookup starts in cycle 1 both before and now.

Timing at the unit boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every writeback field and the IFU redirect leave the IFU from flops, and the
s3 prediction enters ``f5_pred`` through one multiplexer. The IFU takes
``flush.backend`` alone as a back-end flush, so the late s2 and s3 overrides
that ``flush.valid`` carries stay off the fetch and lookup address. The FTQ
raises ``backend`` only with ``valid``, which ``a_backend_with_valid``
asserts. The FTQ drives ``flush.target`` from the back-end redirect alone.
``make synth-kept`` reports the worst path of each boundary below, with the
units kept as hierarchy, on this commit's RTL.

=========================================== ============ =================================================
Boundary                                    Worst slack  Worst path
=========================================== ============ =================================================
IFU to FTQ                                  +315 ps      ``wb_ptr_q`` to the FTQ's fetch targets
FTQ to IFU and micro-op cache               +290 ps      ``commit_ptr`` to the micro-op cache's skid
                                                         register
BPU to the F5 registers                     +752 ps      s3 to ``f5_fresh``
BPU to the IFU by any way                   +133 ps      s3 through the FTQ's override flush to the
                                                         micro-op cache's skid register
=========================================== ============ =================================================

The FTQ's ``req_ready`` comes from the request buffer's flops and the FTQ's
own flush, so no path runs from the FTQ through the memory side's kill
compares and back. The FTQ's request enters the memory side only in a cycle
without an override, which keeps the override's pointer compare off the
memory side's F1 registers.

Micro-op cache
--------------

The micro-op cache (``rtl/uop``) keeps blocks' ops as F4 placed them, and a
hit enters F5 in cycle 3 instead of 5. Every block is also requested on the
cache path (see the memory side's document, Lookup verdict), and F5 takes one
copy of each in FTQ order, so the cache may drop a lookup, line or fill.

Structure
~~~~~~~~~

The cache holds 256 lines of 8 ops in 32 sets (start PC bits 9:5) of 8 ways
with a 7-bit pseudo-LRU tree each. A block of more than 8 ops takes two lines
in one set. Tags sit in a 32 x (8 x 64) SRAM and ops in two 128 x 1,080 SRAM
banks (way bit 2, row ``{set, way[1:0]}``). Valid, G, ASID, an 8-bit fill key
(a fold of the other tag fields) and pseudo-LRU state are flops.

========= ====== ==================================================================
Field     Bits   Meaning
========= ====== ==================================================================
``pc``    44     start PC bits 49:10 and 4:1
``skip``  1      the block skipped its first parcel
``line``  1      line number
``mode``  2      0 bare or machine mode, 1 Sv39, 2 Sv48
``priv``  2      privilege
``start`` 5      first parcel: the skip bit for line 0, line 0's ``end`` for line 1
``end``   5      parcel after the last op, 17 for a spill
``count`` 3      ops minus one
parity    1      even, over the other 63 bits
========= ====== ==================================================================

An op takes 135 bits, with a 22-bit direct target offset and a parity bit.

Fill
~~~~

A block that completes F5 from the cache path with ``CTRL.UOP_CACHE`` 1 is
filled, unless its window had an exception, is a faulting redirect target or
crosses a 4 KiB page (start PC bits 11:5 all ones), or its lookup missed only
because a fill wrote its ways meanwhile. The fill takes F4's untrimmed ops, 0
to 7 as line 0 and 8 to 15 as line 1. The tag takes the context in force and
the page's G bit (1 without translation).

The fill is registered at the end of the completion cycle, then chooses one
line's way per cycle, line 0 first, and writes it in the next cycle. A fill
that completes while the previous line 1 waits is dropped. The way is the
valid way with the same fill key, else the first invalid way, else the
pseudo-LRU victim. Line 1 takes a way of the other bank, with the victim from
that bank's half of the tree, and its write invalidates a valid way with its
fill key in line 0's bank. A way is chosen from the set as the write of that
cycle leaves it, with the written way valid and the way it invalidates
invalid, so no two valid ways of a set hold one fill key. A fill touches its
way. A back-end redirect that carries ``fence.i`` or ``sfence.vma``
or changes privilege, mode, ASID or PMP drops every line not yet written,
including one whose way is chosen in its cycle.

Lookup
~~~~~~

Every window request accepted with ``CTRL.UOP_CACHE`` 1 is looked up, and
``mem.req_lookup`` carries that bit. A lookup that U1 cannot take waits in a
one-entry skid register, and F0 holds FTQ requests while it is full. An IFU
redirect's fetch is looked up with its request even then, and its lookup goes
ahead of the waiting one, which is always younger than the redirected entry
and dies with it (``a_uop_redirect_skid``).

U0 reads the set's tags, U1 compares the 8 ways for both lines and both skips,
checks tag parity and reads both lines, U2
registers them, and U3 checks data parity and decides.

A way matches when it is valid, its ``pc``, ``line``, ``skip``, ``mode`` and
``priv`` equal the block's, and it has G set or the current ASID. U1 expects
skip 1 when the previous lookup, for the entry just before, found a block
whose last line has ``end`` 17 and this block starts 32 bytes after it. It
takes the other form when the expected one is not cached.

The block is found when line 0 matches and, if its ``end`` is below 16, line 1
matches with the same skip, a ``start`` equal to line 0's ``end`` and the
other bank, and no valid way of the set has a tag parity error. A way that a
fill writes in or after the tag read cycle is left out of the compare and
parity check, and a fill into a found way in the U1 cycle makes a miss.

Hit rule and merge
~~~~~~~~~~~~~~~~~~

``next_ptr`` is set to ``flush.ptr + 1`` by a back-end flush and advances when
a block enters F5. A block in F4 or U3 enters when its pointer is ``next_ptr``
and F5 is empty or completes a final, written block. U3's copy wins, and F4's
is dropped. U3 decides as its block leaves:

==================================================== ==============================
U3 block                                             Result
==================================================== ==============================
not found, or older than ``next_ptr``                miss
found, its turn, data parity error                   miss, lines invalidated
found, its turn, skip differs from the one handed on miss
found, its turn, otherwise                           hit, enters F5
found, not its turn                                  waits, with U1 and U2
==================================================== ==============================

F4's rule gives the skip handed on.

The F5 data registers capture the candidate whenever it has its turn. Only
the valid bit and ``next_ptr`` wait for the cycle's late kills, so a killed
candidate leaves its data in an empty F5.

Early release
~~~~~~~~~~~~~

F5 releases a block's lane 0 op alone when the block came from U3, its
prediction is not final, ``f5_written`` is 1, it did not skip, the buffer and
delivery register are empty, it does not complete and no back-end flush
arrives. The block completes or is flushed within two cycles, and its other
kept ops follow shifted down a lane. The released op is not valid at the port
before its block completes. When an override not from s3 leaves ``chk_final`` 0
next cycle, the IFU registers ``dlv_hold`` for that cycle. The op can thus
transfer in the completion cycle, and the back end may commit it or redirect
on it in the next cycle, together with the block's writeback (see the FTQ's
document, Check read).

Invalidation
~~~~~~~~~~~~

A back-end redirect's invalidation lands on the flops at the end of the next
cycle, which U1 already applies in that cycle.

==================================================== ==========================================
Redirect                                             Lines cleared
==================================================== ==========================================
``rd_fence_i``                                       all
``sfence.vma`` with ASID, address not compared       valid ones with G clear and that ASID
``sfence.vma`` without ASID                          all
``rd_pmpcfg`` or ``rd_pmpaddr`` changed              all
==================================================== ==========================================

Parity, enable and events
~~~~~~~~~~~~~~~~~~~~~~~~~

U3 checks the parity of every op found, and an error makes a miss. In the
cycle after U3 decides, the ways with bad tags, or both lines for a data
error, are invalidated, and ``uop_events.parity_error`` is raised if one was
still valid and not already being dropped. A fill into the way in that cycle
wins. A hit's pseudo-LRU touches also land in that cycle.

U0 and the fill read ``cfg.uop_cache``. While it is 0 no lookup starts, no fill
is written and U1 to U3 empty, but lines are kept and still invalidated. For
``uop_events`` see the interface specification, Event bundles.

Instruction buffer
------------------

An enqueue writes 16 lanes from the write pointer
and advances it by the lanes in ``enq_mask``, which runs from lane 0.
``enq_ready`` is high while at most 32 entries are held. ``dlv_hold`` keeps
``dlv_valid`` low and the delivery register from loading.

The delivery register loads the next eight ops when it is empty or its bundle
transfers, taking ops from the same cycle's enqueue when the buffer holds
fewer. ``dlv_pc`` is the op's 50-bit PC sign-extended, or with
``pc_from_redirect`` the last back-end ``redirect_target``. A back-end flush
empties the buffer and the register in the next cycle and drops the enqueue of
its cycle.

Reset
-----

Reset clears all control state, with ``next_ptr`` at entry 0. The micro-op
SRAMs are not walked. ``lvf_ifu_bind.sv`` binds
``lvf_ifu_checker``, ``lvf_ifu_request_checker`` and ``lvf_ibuf_checker``,
and ``lvf_uop_bind.sv`` binds ``lvf_uop_checker``.

Limitations
-----------

* When both skip forms are cached and the block ahead was not found, U1
  expects skip 0, and a block that needs skip 1 takes the cache path.
* The s2 and s3 overrides reach the IFU's kills from the BPU through the FTQ
  without a flop (Timing at the unit boundaries).
* A micro-op fill that completes while line 1 of the previous fill waits is
  dropped, because the fill holds one block at a time (Fill).
* An ``sfence.vma`` that names an address clears every valid line with G
  clear of its ASID, or every line when it names no ASID (Invalidation),
  because lines do not record their page size.
* A parity drop can clear a line that a fill wrote into the same way while
  the dropping block was in U2 or U3, because the fill's priority covers only
  the cycle in which the drop lands. Only the new line is lost, so no wrong
  op is delivered.

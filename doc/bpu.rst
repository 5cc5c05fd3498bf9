Branch prediction unit
======================

The branch prediction unit (BPU, ``lvf_bpu``) predicts one fetch block per
cycle and writes it into the fetch target queue (FTQ). It is a four-stage
overriding pipeline. s1 predicts from two small tables in flops, the
next-line predictor (NLP) and the micro-BTB (uBTB), so that a taken branch
costs no cycle. s2 checks that guess against the fetch target buffer (FTB)
and the bimodal direction table, and restarts the pipeline when it disagrees.
s3 takes the final directions from TAGE-SC and the indirect targets from
ITTAGE, the return stack gives return targets at s2 and s3, and s3 restarts
the pipeline when they change the block. Global, path and folded histories are
updated speculatively at every stage, and each FTQ entry keeps a snapshot of
them, so that a redirect restores them in one cycle.

The predictors train only from the commit unit's update packet, exactly once
per committed block.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``boot_pc``
     - in
     - First block start. Registered while ``rst_n`` is low.
   * - ``start``
     - in
     - Every unit has finished its array walk. The BPU remembers a pulse and
       predicts from ``boot_pc`` once its own walk is also done.
   * - ``init_done``
     - out
     - The BPU's own array walk is done.
   * - ``cfg``
     - in
     - ``cfg.nlp``, ``cfg.ubtb``, ``cfg.tage``, ``cfg.sc``, ``cfg.ras`` and
       ``cfg.ittage`` turn the predictions of those tables off (see
       `Configuration`_).
   * - ``ftq``
     - ``lvf_bpu_ftq_if.bpu``
     - s1 enqueue, s2 and s3 results, kill and restart.
   * - ``update``
     - ``lvf_bpu_update_if.bpu``
     - Training packets from the commit unit.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - Selects the next block start and its history, and sends the FTB
       read address. s0 is not a register stage: it is the input side of the
       s1 registers.
   * - s1
     - NLP and uBTB lookup, s1 prediction, FTQ enqueue with the snapshot.
       FTB and TAGE tag match on the read data, bimodal counter read.
   * - s2
     - FTB entry and bimodal prediction, return target from the return
       stack, and the block's push or pop. TAGE provider and SC sum, ITTAGE
       tag compare. Writes ``s2_*`` and overrides when it differs from s1.
   * - s3
     - Final prediction from the TAGE-SC directions, with the ITTAGE target,
       return target and push or pop for the final direction. Writes
       ``s3_*`` with the final prediction, FTB entry and meta. Overrides when
       it differs from s2.

s0 takes the first valid source in this order:

#. ``ftq.restart``, the cycle after a back-end or IFU redirect,
#. an s3 override,
#. an s2 override,
#. the s1 prediction, in the cycle that s1 enqueues,
#. ``boot_pc``, once after the walk and ``start``.

Nothing enters s1 in a cycle with ``ftq.kill``, and ``kill`` clears s1, s2
and s3 at the end of that cycle.

Enqueue and stalls
~~~~~~~~~~~~~~~~~~

s1 raises ``enq_valid`` with its block while it holds one, and the block
moves to s2 in the cycle that ``enq_ready`` is also high. ``enq_ptr`` is
captured with the block and returned later as ``s2_ptr`` and ``s3_ptr``. s2
and s3 never stall.

``enq_valid`` is low in a cycle with ``kill``, with an s2 or s3 override, in
a cycle in which an FTB write buffer is full (see `Write buffers`_), and
while the speculative return stack has no free slot (see `Full speculative
stack`_). While
s1 waits, its start PC and snapshot stay fixed, but its prediction can change
when a training write lands on the NLP or uBTB entry it reads.

Overrides
~~~~~~~~~

s2 compares its prediction and history shift with the ones s1 enqueued. It
flags ``s2_override`` when any of these differ:

* ``taken``,
* ``taken_offset``, when taken,
* ``next_pc``,
* the history bits the block shifts in (see `History`_).

The last rule keeps every younger block's history exact at the price of one
cycle. An s2 override drops the s1 block, and s0 restarts at the s2
``next_pc`` with the history after the s2 block. s3 applies the same rule to
s2's result and drops both younger blocks, so the FTQ rewrites the entry and
s0 restarts with the history of the s3 block, corrected in the same cycle.
s3 differs from s2 only where a TAGE-SC direction differs from the bimodal
one for a branch slot of the FTB entry. An s3 override drops the s2 result
of the same cycle (``s2_valid`` low).

``s2_valid`` and ``s3_valid`` are not gated by ``kill``. In a redirect cycle
the FTQ keeps the results for the redirected entry and older ones, as its
own section specifies.

.. list-table:: Cycles lost per event
   :header-rows: 1

   * - Event
     - Blocks lost
   * - s1 prediction confirmed
     - 0
   * - s2 override
     - 1
   * - s3 override
     - 2
   * - full FTB write buffer
     - 1
   * - full speculative return stack
     - until a commit frees a slot

Predictions
-----------

Each stage writes a complete ``block_pred_t``. ``start_pc`` is the block
start, and a not-taken block has ``next_pc = start_pc + 2 * fall_through``.

.. list-table::
   :header-rows: 1

   * - Source
     - ``taken``, ``taken_offset``, ``taken_is_rvc``, ``next_pc``
     - ``fall_through``
     - ``ftb_hit``, ``slot_valid``, ``slot_offset``
   * - s1 uBTB hit (enabled)
     - from the entry and its counters, as for the FTB
     - entry
     - 1, the entry's slots
   * - s1 NLP hit (enabled, no uBTB hit), taken entry
     - taken at the stored offset, target from the stored low bits
     - 16
     - 0, none
   * - s1 NLP hit, fall-through entry
     - not taken
     - stored value
     - 0, none
   * - s1 miss
     - not taken
     - 16
     - 0, none
   * - s2 FTB hit
     - first taken slot, else not taken
     - entry
     - 1, the entry's slots
   * - s2 FTB miss
     - not taken
     - 16
     - 0, none
   * - s3, FTB hit
     - as for s2, with the TAGE-SC directions and the ITTAGE target of an
       indirect jump
     - entry
     - 1, the entry's slots
   * - s3, FTB miss
     - s2's prediction
     - s2's
     - s2's

A slot is taken when it is valid and is a jump, or is a branch with
``always_taken`` set or a counter of 2 or more. The counter comes from the
uBTB entry at s1 and from the bimodal table at s2, and s3 takes the
direction from TAGE-SC (see `TAGE-SC`_). Slot 0 is tested before slot 1. At
s2 and s3 a taken slot 1 with ``is_ret`` set predicts the return stack's top,
and at s3 a taken slot 1 that is a ``jalr`` without ``is_ret`` predicts the
ITTAGE target (see `Return stack`_ and `ITTAGE`_). ``s2_ftb_entry`` and ``s3_ftb_entry`` are the decoded FTB entry on a
hit (invalid slots read as zero) and all zero on a miss.

Every prediction covers at least the first parcel of its block. A block that
was not taken with a ``fall_through`` of 0 would end at its own start, and
its next PC would be its start, so fetch would repeat it forever. The FTB and
uBTB decode therefore reads a stored ``fall_through`` of 0 as 16, the NLP
stores 16 as 0 and reads it back as 16, and a miss predicts 16. The decode
reads such an entry as a full block rather than as a miss, because a miss
would make the commit unit fill a second way with the same block. The commit
unit reads the entry it updates in the same way (see the commit unit's
document, section FTB entry build). No unit writes such an entry today, so
the rule costs nothing in normal operation.

``s3_meta`` holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``nlp_hit``
     - the NLP tag matched at s1 and ``cfg.nlp`` was set
   * - ``ubtb_hit``
     - the uBTB provided the s1 prediction
   * - ``ftb_hit``, ``ftb_way``
     - the FTB hit at s2, and its way
   * - ``ftb_stamp``
     - the writes of the block's FTB bank that had reached the SRAM when s0
       read it (see `Repeated misses`_)
   * - ``bim_ctr``
     - the two bimodal counters read for the block
   * - ``tage_meta``, ``sc_meta``
     - the TAGE and SC meta of the block (see `TAGE-SC meta`_)
   * - ``ittage_meta``
     - the ITTAGE provider of the block (see `ITTAGE meta`_)

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Size
     - Storage
     - Index
     - Tag
   * - NLP
     - 128 entries, direct mapped
     - flops, 6,144 bits
     - ``pc[11:5] ^ pc[18:12]``
     - ``{pc[4:1], pc[22:12]}``, 15 bits. With the index it fixes
       ``pc[22:1]``, so two blocks of one 8 MiB region never share an entry
   * - uBTB
     - 32 entries, fully associative, pseudo-LRU
     - flops
     - none
     - ``pc[20:1] ^ pc[39:21] ^ pc[49:40]``, 20 bits, each term
       zero-extended
   * - FTB
     - 2,048 entries, 2 banks of 256 sets of 4 ways, pseudo-LRU per set
     - 8 single-port SRAMs of 256 x 102 (one per bank and way), each three
       256 x 34 macros. Replacement state in flops
     - bank ``pc[5]``, set ``pc[13:6] ^ pc[21:14] ^ pc[4:1]`` (the last term
       zero-extended), so the blocks that start in one 32-byte half line
       spread over up to 16 sets
     - ``{pc[49:14], pc[4:1]}``, 40 bits, so a hit is exact
   * - bimodal
     - 1,024 entries of two 2-bit counters, one per FTB slot
     - flops, 4,096 bits
     - ``pc[10:1] ^ pc[20:11]``
     - none

``pc`` is the block start PC. The FTB reads one bank in s0. In s1 it compares
the tags of all eight ways, keeps the matches of the bank it read, and
registers the decoded entry of the lowest matching way into s2. A set never
holds one block in two ways (see `Repeated misses`_), so at most one way
matches.

The NLP is read by the s1 lookup and by training in the same cycle, so it is
built of flops although it holds more than 4,096 bits.

Compressed targets
~~~~~~~~~~~~~~~~~~

The FTB, the uBTB and the NLP store a target as its low bits and a 2-bit
region state. The upper bits are the block start's, plus or minus one, so
every candidate is ready before the lookup and the lookup itself holds no
adder.

.. list-table::
   :header-rows: 1

   * - Target of
     - Low bits kept
     - Region
   * - FTB slot 0
     - ``target[12:1]``
     - 8 KiB (``pc[49:13]``)
   * - FTB slot 1, NLP
     - ``target[22:1]``
     - 8 MiB (``pc[49:23]``)

.. list-table::
   :header-rows: 1

   * - Region state
     - Upper target bits
   * - 0 same
     - those of the block start
   * - 1 next
     - the block start's plus one
   * - 2 previous
     - the block start's minus one
   * - 3 far
     - FTB and uBTB: those of the block start, so the prediction is wrong.
       NLP: the entry is a fall-through entry.

A direct branch always fits slot 0 and a ``jal`` always fits slot 1. The NLP
keeps branch and jump targets alike in the slot 1 format, so it holds a
``jal`` whose target lies in the 8 MiB region of its block or the next or
previous one, and it uses the same region bases as the FTB and uBTB. A
``jalr`` whose target lies further away is stored as far and mispredicts until
the indirect predictor exists. The commit unit then sees the entry
differ from the one it builds and writes it again on every commit.

FTB entry
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Entry valid.
   * - ``tag``
     - 40
     - As above.
   * - ``fall_through``
     - 5
     - 1 to 17. A stored 0 reads as 16.
   * - slot 0: ``valid``, ``offset``, ``is_rvc``, ``always_taken``,
       ``target_low``, ``region``
     - 1, 4, 1, 1, 12, 2
     - A conditional branch.
   * - slot 1: ``valid``, ``offset``, ``is_rvc``, ``kind``, ``is_call``,
       ``is_ret``, ``always_taken``, ``target_low``, ``region``
     - 1, 4, 1, 2, 1, 1, 1, 22, 2
     - A branch or a jump.

The uBTB keeps the same fields without the FTB tag, with its own 20-bit tag
and two 2-bit counters, 86 bits in all.

NLP entry
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Taken entry
     - Fall-through entry (region 3)
   * - ``valid``, ``useful``
     - 1, 1
     - reset to 0
     - reset to 0
   * - ``tag``
     - 9
     - as above
     - as above
   * - ``offset``
     - 4
     - offset of the taken instruction
     - ``fall_through``, 0 meaning 16
   * - ``is_rvc``
     - 1
     - the taken instruction is compressed
     - 0
   * - ``br_before``
     - 1
     - a not-taken branch precedes it
     - 1
   * - ``taken_is_br``
     - 1
     - it is a conditional branch
     - two not-taken branches
   * - ``target_low``, ``region``
     - 22, 2
     - target, as FTB slot 1
     - 0, 3

History
-------

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Rule
   * - global history buffer
     - 512 bits, circular
     - A shifted bit is written at ``ghist_ptr``, and the pointer then
       increments modulo 512. Bit ``ghist_ptr - 1`` is the youngest.
   * - ``ghist_ptr``
     - 9
     - Counts the bits shifted in since reset, modulo 512.
   * - ``path_hist``
     - 16
     - On a block that ends taken,
       ``path_hist = (path_hist << 1) ^ start_pc[16:1] ^ taken_offset``.
   * - folded histories
     - 89
     - See below.

Each block shifts in one bit per conditional branch slot up to and including
the taken one: 0 for a not-taken branch and 1 for the taken branch. Jumps add
no bit, and a block never shifts more than two. For an FTB or uBTB hit these
are its branch slots by their predicted direction. An NLP taken entry shifts
``br_before`` zeros followed by a 1 when ``taken_is_br`` is set. An NLP
fall-through entry shifts one 0, or two when ``taken_is_br`` is set. A miss
shifts nothing.

The four tagged tables use history lengths 8, 21, 55 and 144. The history of
length L is folded into width W as

``fold[i mod W] ^= h[i]`` for ``i = 0 .. L-1``,

where ``h[0]`` is the youngest bit. Shifting in bit b updates a fold
incrementally: bit ``(L - 1) mod W`` is flipped by the bit that leaves the
window, the fold rotates left by one, and b is added into bit 0.

.. list-table::
   :header-rows: 1

   * - Table
     - Length
     - Folds kept (width)
   * - 0
     - 8
     - the 8 raw bits, which serve every width of 8 or more
   * - 1, 2, 3
     - 21, 55, 144
     - ``index`` (10), ``tag`` (9), ``alt_tag`` (8)

The statistical corrector and the indirect predictor are planned to index
with these folds, so no further folds are kept.

Snapshot
~~~~~~~~

``enq_snapshot`` is the state before the block.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``ghist_ptr``, ``path_hist``, ``folded_hist``
     - 9, 16, 89
     - As above.
   * - ``hist_oldest``
     - 8
     - For each table, the two bits that the next two shifts drop:
       ``ghist[ptr - L]`` in bit 0 and ``ghist[ptr - L + 1]`` in bit 1.
       Restores use them and never read the buffer.
   * - ``ras_ssp``, ``ras_tosr``, ``ras_tosw``, ``ras_top``
     - 5, 5, 5, 50
     - The speculative return stack before the block (see `Return
       stack`_). ``ras_tosr`` and ``ras_tosw`` hold bits 4:0 of the slot
       pointers.
   * - ``ras_tosr_wrap``, ``ras_tosw_wrap``, ``ras_tosr_valid``
     - 1, 1, 1
     - Bit 5 of the slot pointers, and whether ``ras_tosr`` names a slot.
   * - ``ras_sctr``
     - 5
     - Zero. Entries are not shared, so no counter is kept.

Restore
~~~~~~~

A restart rebuilds the redirected block's bits from the snapshot, then uses
the result in s0 of the same cycle. The bits are, in order:

#. a 0 for each slot in ``restart.pred`` with ``slot_valid`` set and
   ``slot_offset`` below ``restart.cfi_offset``,
#. ``cfi_taken`` when ``cfi_valid`` is set and ``cfi_kind`` is a branch,

keeping at most the first two. ``path_hist`` takes the block when
``cfi_valid`` and ``cfi_taken`` are both set, with ``cfi_offset`` as the
offset. The return stack is restored as its own section gives. The buffer
bits of a block are written one cycle after it leaves
s0, which is early enough because no window reads a bit younger than eight.
Because the buffer holds 512 bits and at most 64 blocks of two bits are in
flight, a restore never depends on a bit that a younger block overwrote.

Training
--------

The BPU takes a packet when ``update.valid`` and ``update.ready`` are both
high, holds it for one cycle, and applies it to every table in the cycle it
leaves, once. The uBTB entry itself is written one cycle later (see `uBTB
write`_). ``update.ready`` is low only before ``init_done`` and while the
packet held has an FTB write for a bank whose write buffer is full.

.. list-table::
   :header-rows: 1

   * - Table
     - Rule
   * - FTB
     - With ``ftb_write``, ``new_entry`` is written at ``start_pc``, into the
       way ``meta.ftb_way`` when ``old_hit`` is set. Otherwise it goes to
       the way of a recent write of the same block or to the pseudo-LRU
       victim, or it is dropped (see `Repeated misses`_). The way written is
       touched. An s2 hit also touches its way, before the write when both
       name one set.
   * - bimodal
     - The counter of each slot with ``br_valid`` steps toward
       ``br_taken``, saturating at 0 and 3. The counters are read in the
       same cycle, so back-to-back packets for one entry both count.
   * - NLP
     - See below.
   * - TAGE-SC
     - Every packet, see `TAGE-SC training`_.
   * - uBTB
     - On a tag hit the counters of the ``br_valid`` slots step as for the
       bimodal table, and the entry takes the block's FTB entry when there is
       one. Otherwise,
       when the NLP asks for it (or ``cfg.nlp`` is off and the block ended
       taken) and the taken target lies within one 8 MiB region of the
       block start (its slot 1 region is not far), the pseudo-LRU victim is
       filled with the block's FTB entry
       and counters of 2, or 1 for a branch that was not taken. A hit or a
       fill is touched, after the s1 touch of the same cycle. The entry is
       written in the next cycle.
   * - return stack
     - The committed stack takes the block's push or pop (see `Committed
       stack`_).
   * - ITTAGE
     - See `ITTAGE training`_.

The block's FTB entry is ``new_entry`` with ``ftb_write`` and ``old_entry``
with ``old_hit``. Without either the uBTB is not filled, and the NLP cannot
build a fall-through entry. A block ends taken when ``cfi_valid`` and
``cfi_taken`` are both set.

NLP training
~~~~~~~~~~~~

The NLP wants a taken entry for a block that ended taken, and a fall-through
entry for one that did not when the block's FTB entry has one or two branch
slots, no jump and a ``fall_through`` of 1 to 16. It compares that with the
entry at the block's index:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - no entry can be built (a far target, or a block that did not end
       taken and whose FTB entry is unknown, has no branch slot, has a jump
       or falls through past 16)
     - invalidate the entry if its tag matches. A taken block also goes to
       the uBTB unless it is there.
   * - the entry matches in every field
     - set ``useful``
   * - tag matches, entry invalid, or ``useful`` clear
     - write the wanted entry with ``useful`` set
   * - another block's useful entry
     - clear ``useful``. A taken block also goes to the uBTB unless it is
       there.

So the uBTB fills only with taken blocks that collide in the NLP, and an NLP
entry that is not used again before the next collision is replaced.

uBTB write
~~~~~~~~~~

The uBTB decides its update in the cycle the packet is applied and writes
the entry one cycle later. The decision (hit or fill, way, tag, FTB entry and
counters) is held in a write register, which reset clears. In the write
cycle:

* the s1 lookup sees the entry as it was before the write, so a block
  filled by the packet of cycle t hits at s1 from cycle t + 2 on,
* the training lookup of the next packet sees the table as the write will
  leave it. A pending fill replaces the tag of its way, and a hit on the way
  being written steps that write's counters.

So two packets for one block in consecutive cycles never fill two ways, both
count, and no update is lost. The pseudo-LRU state is touched in the
training cycle, as the table above gives it.

Repeated misses
~~~~~~~~~~~~~~~

A block can be predicted again before its first fill reaches the FTB, for
example a tight loop while commits wait. Every copy then misses at s1 and
reaches training with ``old_hit`` clear. The FTB keeps each set free of a
second way with the same tag by remembering its recent writes.

Each bank numbers its writes with an 8-bit count (``FTB_SEQ_W``) and keeps
the last 16 of them (``FTB_RECENT``) in flops, each with its set, tag and way,
in the slot given by the low bits of its number. When s0 reads a bank, the
FTB notes how many of the bank's writes have reached the SRAM (the count less
the write buffer's fill), and the block carries that number to training as
``meta.ftb_stamp``. The writes that the lookup did not see are the ones
numbered from ``ftb_stamp`` on.

A packet without ``old_hit`` is placed as follows:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - a recent write of the bank has the block's set and tag
     - write the way recorded there
   * - no match, and at most 16 writes of the bank were not seen by the
       lookup
     - all of them are recorded, so none of them filled the block. Write
       the pseudo-LRU victim.
   * - no match, and more than 16 writes were not seen
     - drop the FTB write. The packet still trains the other tables, and
       the block is filled at a later miss.

Every write that reaches the write buffer takes the next number and clears
the older recorded writes of the same block or of the same set and way, so a
record never names a way that another block has since taken. A write with
``valid`` 0 records nothing else. The lookup compares 16 entries against the
held packet in parallel with the pseudo-LRU read, and the stamp costs one
8-bit subtract, so training keeps its single cycle. A fill is dropped only
while more than 16 writes of one bank happen between a lookup and its
training, which takes many new blocks in flight at once (cold code with a
stalled back end).

Write buffers
~~~~~~~~~~~~~

Each FTB bank has a write buffer of 4 entries (``lvf_fifo``). A bank's buffer
writes its oldest entry in any cycle in which s0 does not read that bank.
When either buffer is full, s1 does not enqueue for one cycle, so s0 reads
nothing and both buffers drain, unless a restart or an override fires s0 in
that cycle. A buffer never takes an entry while it is full, and no packet is
dropped. The bimodal table and the NLP are flops and write in the cycle the
packet is applied. The uBTB is also flops and writes one cycle later.

TAGE-SC
-------

The tagged geometric predictor (TAGE) and the statistical corrector (SC)
give the final direction of both branch slots at s3. They sit in
``lvf_tage_sc``, which holds ``lvf_tage`` (four tagged tables, useful bits,
the alternate-prediction counter and the allocation LFSR) and ``lvf_sc``
(four corrector tables and the adaptive threshold). The bimodal table is the
base predictor. The unit looks up every block that s0 sends, returns the
directions and meta at s3, and trains from the commit unit's packets using
the meta that the lookup produced. Training never stalls a lookup and is
never dropped.

In this section a counter written as signed is two's complement. "Steps
toward o" means plus one when o is taken and minus one otherwise,
saturating at the counter's limits. ``pc`` is the block start, ``path`` is
``path_hist`` and ``t0`` to ``t3`` are the fields of ``folded_hist``, all
from the history state before the block (the block's snapshot). ``t0[i]`` is
``h[i]``, the i-th youngest history bit.

Unit ports
``cfg.ras`` acts on the s2 and s3 return targets and ``cfg.ittage`` on the s3
indirect target of the cycle in which they are seen, and both tables keep
working while disabled.
~~~~~~~~~~

All inputs and outputs are flat ports, timed against ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset.
   * - ``init_valid``, ``init_row``
     - in
     - 1, 8
     - Array clear walk, one row per cycle (see `TAGE-SC initialization`_).
   * - ``cfg_tage``, ``cfg_sc``
     - in
     - 1, 1
     - Enables, read in the block's s2 cycle.
   * - ``s0_valid``
     - in
     - 1
     - A block enters s1 at the end of this cycle. The tables are read.
   * - ``s0_pc``, ``s0_hist``
     - in
     - 50, ``hist_state_t``
     - Its start and history state before it.
   * - ``s1_advance``
     - in
     - 1
     - The block in s1 moves to s2 at the end of this cycle.
   * - ``s1_base_taken``
     - in
     - 2
     - Base direction of each slot for the block in s1 (bit 1 of its bimodal
       counter), taken with ``s1_advance``.
   * - ``s3_taken``
     - out
     - 2
     - Final direction of each slot.
   * - ``s3_tage_meta``, ``s3_sc_meta``
     - out
     - 32, 48
     - Meta of the block, kept for its training packet.
   * - ``train_valid``
     - in
     - 1
     - Train with the packet on the ``train_*`` ports in this cycle.
   * - ``train_pc``, ``train_hist``
     - in
     - 50, ``hist_state_t``
     - Block start and the snapshot's history state.
   * - ``train_br_valid``, ``train_br_taken``
     - in
     - 2, 2
     - Slots trained and their resolved directions, as in the update packet.
   * - ``train_tage_meta``, ``train_sc_meta``
     - in
     - 32, 48
     - The block's meta, as ``s3_tage_meta`` and ``s3_sc_meta`` gave it.

``hist_state_t`` is the BPU's history state. The unit reads its
``path_hist`` and ``folded_hist`` fields and ignores ``ghist_ptr``.

A block is looked up in the cycle c in which ``s0_valid`` is high. It sits in
s1 until the cycle d (d > c) in which ``s1_advance`` is high. A cycle with
``s0_valid`` replaces the s1 block, also when ``s1_advance`` moves the older
one to s2 in the same cycle. The block is in s2 in cycle d + 1, and
``s3_taken`` and the s3 meta describe it in cycle d + 2. In the BPU
``s0_valid`` is ``s0_fire``, ``s1_advance`` is the FTQ enqueue, and
``train_valid`` is the cycle in which a training packet is applied.

``s0_valid`` and ``train_valid`` must be low while ``init_valid`` is high,
and the unit ignores them while ``rst_n`` is low.

Tagged tables
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - History length
     - Index fold ``H``
     - Path term ``P``
     - Tag fold ``G``
   * - T0
     - 8
     - ``{2'b0, t0}``
     - 0
     - ``t0`` reversed: ``G[i] = t0[7 - i]`` for i below 8, ``G[8] = 0``
   * - T1
     - 21
     - ``t1.index``
     - ``path[9:0]``
     - ``t1.tag ^ {t1.alt_tag, 1'b0}``
   * - T2
     - 55
     - ``t2.index``
     - ``path[15:6]``
     - ``t2.tag ^ {t2.alt_tag, 1'b0}``
   * - T3
     - 144
     - ``t3.index``
     - ``{path[4:0], path[15:11]}``
     - ``t3.tag ^ {t3.alt_tag, 1'b0}``

For table j:

* ``index = pc[10:1] ^ pc[20:11] ^ H ^ P``, 10 bits,
* ``tag = pc[9:1] ^ pc[29:21] ^ G``, 9 bits.

Each table has 1,024 rows. A row holds one entry per slot, and both slots of
a block use the same row and tag. Slot k of the row predicts slot k of the
block.

.. list-table:: Tagged entry, per slot
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Entry allocated.
   * - ``tag``
     - 9
     - As above.
   * - ``ctr``
     - 3
     - Signed prediction counter, -4 to 3. Taken when 0 or more, weak when
       -1 or 0.
   * - ``u``
     - 2
     - Useful counter, 0 to 3.

A table is four banks of 256 rows (bank ``index[9:8]``, row
``index[7:0]``). A bank is a two-port RAM (``lvf_sram_1r1w``, one 128 x 64
macro) of 128 words of 60 bits, and word w holds row 2w in bits 29:0 and row
2w + 1 in bits 59:30. A row holds slot 0 in its bits 12:0 and slot 1 in bits
25:13, each as ``{valid, tag, ctr}``, then the u of slot 0 in bits 27:26 and
of slot 1 in bits 29:28. A lookup reads one bank of each table, so it returns
the u of its row in every table along with the entries. Training writes and
the aging walk use the write port and its bit mask, so each changes only the
fields it names.

Lookup
~~~~~~

For each slot k, a table hits when the entry in its row is valid and its tag
matches. The provider is the hitting table of the longest history. The
alternate prediction ``alt_taken`` is the direction of the next hitting table
below the provider, or the base direction when there is none (also when no
table hits). With provider counter p:

.. list-table::
   :header-rows: 1

   * - Case
     - TAGE direction ``tage_taken``
   * - no table hits
     - base direction
   * - p weak (-1 or 0) and ``use_alt`` 0 or more
     - ``alt_taken``
   * - otherwise
     - p is 0 or more

``use_alt`` is one 4-bit signed counter (-8 to 7) shared by both slots,
reset to 0 and read in the block's s2 cycle. It decides whether newly
allocated entries, which start weak, give way to the alternate prediction.

Statistical corrector
~~~~~~~~~~~~~~~~~~~~~

The SC has four tables of 128 rows. A row holds a signed 6-bit counter (-32
to 31) for each slot k and each TAGE direction d, counter (k, d) in bits
``(2k + d) * 6`` and up of a 24-bit word. Each table is a two-port RAM
(``lvf_sram_1r1w``, 3,072 bits, so flops). With ``s = pc[7:1] ^ pc[14:8]``
the indexes are:

.. list-table::
   :header-rows: 1

   * - Table
     - History
     - Index, 7 bits
   * - SC0
     - none
     - ``s``
   * - SC1
     - 4
     - ``s ^ {3'b0, t0[3:0]}``
   * - SC2
     - 8
     - ``s ^ t0[6:0] ^ {6'b0, t0[7]}``
   * - SC3
     - 21
     - ``s ^ t1.index[6:0] ^ {4'b0, t1.index[9:7]}``

For slot k, c_i is the counter (k, ``tage_taken``) of table i, and p is the
provider counter. The sum is

``total = (2 c_0 + 1) + (2 c_1 + 1) + (2 c_2 + 1) + (2 c_3 + 1) + 8 (2 p + 1)``

which lies between -308 and 308. The SC direction is ``total >= 0``, and the
SC is confident when a table hit and ``|total| >= theta``. ``theta`` is an
8-bit unsigned threshold, reset to 24, read in the block's s2 cycle.

Final direction
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``cfg_tage``, ``cfg_sc``
     - ``s3_taken[k]``
   * - 0, either
     - base direction
   * - 1, 0
     - ``tage_taken``
   * - 1, 1
     - the SC direction when confident, else ``tage_taken``

The enables are read in the block's s2 cycle, so changing them in mid-run
only changes the directions of blocks from then on. The lookups, meta and
training do not depend on them, and a disabled predictor keeps training.

TAGE-SC meta
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - ``s3_tage_meta``
     - 32
     - Slot 0 in bits 15:0, slot 1 in bits 31:16. The rows below give the
       bits within a slot's half.
   * - ``useful``
     - bits 15:8
     - The u that the lookup read for this slot in each table, table j in
       bits ``2 j + 9`` and ``2 j + 8``, whether or not the table hit.
   * - ``hit``
     - bit 7
     - A table hit.
   * - ``provider``
     - bits 6:5
     - The provider's table number, 0 when no table hit.
   * - ``ctr``
     - bits 4:2
     - p, 0 when no table hit.
   * - ``alt_taken``
     - bit 1
     - As above.
   * - ``tage_taken``
     - bit 0
     - As above.
   * - ``s3_sc_meta``
     - 48
     - Slot 0 in bits 23:0, slot 1 in bits 47:24, each the four counters
       c_0 to c_3, c_i in bits ``6 i + 5`` to ``6 i``, read whether or not a
       table hit.

The BPU writes them into ``s3_meta.tage_meta`` and ``s3_meta.sc_meta``
(``TAGE_META_W`` 32, ``SC_META_W`` 48), the FTQ keeps them in its
predictor-meta sub-queue, and the commit unit returns them unchanged in the
block's training packet.

TAGE-SC training
~~~~~~~~~~~~~~~~

A packet with ``train_valid`` trains each slot k with ``train_br_valid[k]``
set, with outcome o = ``train_br_taken[k]`` and that slot's meta. The
indexes and tags are computed from ``train_pc`` and ``train_hist`` as for the
lookup, so they name the rows that the lookup read. Prediction and useful
counters come from the meta, not from the tables, so a second packet for an
entry that was looked up before the first one was written writes over it.
``use_alt``, ``theta`` and its counter, the LFSR and the reset count are read
as they are at the start of the cycle. In the steps below, u of table j is
the value that table j's recent list holds for the training row and slot k
(see `Recent useful writes`_), or else the meta's ``useful`` field of table j
for the slot.

For each trained slot, in the tagged tables:

#. Provider. When ``hit``, the entry (``provider``, slot k) is written with
   ``valid`` 1, the training tag and ``ctr`` stepped toward o from the meta
   ``ctr`` (-4 to 3).
#. Useful. When ``hit`` and the provider's direction (``ctr`` 0 or more)
   differs from ``alt_taken``, the provider's u steps toward 3 when the
   provider's direction equals o and toward 0 otherwise, and the result is
   written to (``provider``, slot k), also when it saturated.
#. Alternate counter. When ``hit``, ``ctr`` is weak and the provider's
   direction differs from ``alt_taken``, ``use_alt`` steps up when
   ``alt_taken`` equals o and down otherwise. Slot 0 steps first, and slot 1
   steps from its result.
#. Allocation. When ``tage_taken`` differs from o and the provider is not T3
   (or no table hit), the candidates are the tables above the provider (all
   four when no table hit). A candidate is free when its u is 0. When none
   is free, every candidate's u minus one is written to its training row
   and slot k. Otherwise the lowest free table is taken, or the second
   lowest free table when there is one and the slot's LFSR bit is 1. The
   taken entry is written with ``valid`` 1, the training tag and ``ctr`` 0
   when o is taken or -1 otherwise, and its u is written with 0.

Slot k uses bit k of the LFSR. The LFSR is 16 bits, reset to ``16'h0001``,
and steps in every cycle with ``train_valid`` and any ``train_br_valid`` bit
set: ``lfsr = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 16'h0)``.

In the SC, only for a slot whose meta has ``hit``: the sum is formed again
from the meta (its c_i and p), with the direction and magnitude as above.
When the SC direction differs from o, or ``|total| < theta``, each c_i steps
toward o and is written to counter (k, ``tage_taken``) of its table and row.

The threshold has a 7-bit signed counter ``tc``, reset to 0. Each SC-trained
slot adds 1 to it when the SC direction differed from o, and subtracts 1 when
it equalled o (so ``|total| < theta``). With ``n`` the sum of the packet's
steps and ``tc + n`` the result:

* 32 or more: ``theta`` steps up (saturating at 255) and ``tc`` becomes 0,
* -32 or less: ``theta`` steps down (saturating at 0) and ``tc`` becomes 0,
* otherwise ``tc`` takes the result.

Both slots of a packet decide with the ``theta`` of the start of the cycle.

Recent useful writes
~~~~~~~~~~~~~~~~~~~~

A block's meta can be many cycles old when it trains, so each tagged table
keeps a recent list of the last 8 rows whose u training wrote. An entry holds
a valid bit, the row index and, for each slot, a known bit and a u. A 3-bit
pointer per table, reset to 0, names the entry to replace next.

A packet looks up its training row of each table in that table's list. At
most one valid entry holds a row. For slot k, u comes from the matching
entry when its known bit k is set, and from the meta otherwise.

At the end of a cycle in which a packet writes any u of table j, and no aging
walk runs at the start of that cycle, the list of table j takes the written
values. When an entry matches the row, each slot written gets its u and its
known bit set, and the other slot stays. Otherwise the entry at the pointer
becomes valid with the row, the written slots' u and known bits and the other
slot's known bit clear, and the pointer steps by one (8 wraps to 0).

Reset, every cycle with ``init_valid`` and every packet that wraps the reset
count clear the valid bits and the pointers of all lists, and a clear wins
over a write in the same cycle. The lists thus stay empty while an aging
walk runs, whose clears they would miss.

Useful reset
~~~~~~~~~~~~

A 14-bit count, reset to 0, counts the packets with ``train_valid`` and any
``train_br_valid`` bit set. When such a packet finds the count at 16,383, the
count wraps to 0, the reset phase (reset to 0) toggles, and an aging walk
starts in the next cycle. The walk clears bit 1 of every useful counter when
the phase is 1 and bit 0 when it is 0, so bit 1 on the first reset after
reset, bit 0 on the second, and so on alternately. Every 16,384 trained
packets the counters age gracefully, and an entry that stops being useful
becomes free within two periods.

The walk visits RAM words 0 to 127 in order and holds a done flag for each
of the 16 banks. In every cycle of the walk, each bank whose flag is clear
and whose write port carries neither a training write (of the packet of the
previous cycle) nor the array walk in that cycle writes the current word,
with 0 in the phase bit of its four useful counters and every other bit
masked, and sets its flag. At the end of a cycle in which
all 16 flags are set (those set in the cycle included), the flags clear and
the walk moves to the next word, or ends after word 127. The walk takes at
least 128 cycles. A wrap while a walk runs restarts it at word 0 with the new
phase. The packet that wraps the count writes its own u in the next cycle,
in which its banks are busy, so the walk ages them after it.

Writes and their timing
~~~~~~~~~~~~~~~~~~~~~~~

A packet writes each tagged table and each SC table at most once, because
both slots share one row and the bit mask keeps their fields apart. A tagged
table is written when one of its entries or u is written in the steps above.
The writes of the packet of cycle t are registered and reach the RAMs in
cycle t + 1 through their own write ports, which no lookup uses. A read and a
write of one word in the same cycle return the old word. Hence:

* a lookup of cycle c sees the table writes (entries and u) of every packet
  of cycle c - 2 or earlier, and none of later ones, and the aging writes of
  cycle c - 1 or earlier,
* ``use_alt`` and ``theta`` in a block's s2 cycle e include every packet of
  cycle e - 1 or earlier,
* ``tc``, the LFSR, the reset count and the reset phase change at the end of
  the packet's own cycle.

There is no write buffer. The write register of a table is free again in
every cycle, so training takes one packet per cycle and never stalls or
loses a write, and a lookup never waits for training. The aging walk writes
only through write ports that are idle, so it delays neither.

Observation of training
~~~~~~~~~~~~~~~~~~~~~~~

The BPU instantiates the unit as ``u_tage_sc``. A testbench that checks
training from outside can sample, at the rising edge of ``clk``,
``u_tage_sc.train_valid``, which is high in exactly one cycle for each
training packet the BPU applies (the cycle it leaves the BPU), with
``u_tage_sc.train_pc`` its block start and ``u_tage_sc.train_br_valid`` and
``u_tage_sc.train_br_taken`` its slots. ``train_valid`` is formed from
registers and the write-buffer full flags, with no path from an input port of
the BPU.

TAGE-SC initialization
~~~~~~~~~~~~~~~~~~~~~~

Reset sets ``use_alt``, ``tc``, the reset count and the reset phase to 0,
``theta`` to 24, the LFSR to ``16'h0001``, empties the write registers and
stops the aging walk. The RAMs are cleared by the BPU's array walk: in each
cycle with ``init_valid`` and ``init_row`` below 128, word ``init_row`` of
every bank of every tagged table (two rows, ``valid`` and u 0) and row
``init_row`` of every SC table are written with zero. The walk of 256 rows
clears them all.
A reset leaves the tables unknown until the walk ends, which the BPU's
``init_done`` covers.

Timing of the unit
~~~~~~~~~~~~~~~~~~

The indexes are hashed in s0 from the s0 start and history. The start term
``pc[10:1] ^ pc[20:11]`` and each table's history term ``H ^ P`` are formed
apart, and each bank XORs them in its own copy of the read address, so that
no gate drives the address pins of more than one macro. In s1 the tags are hashed from the registered start and history while
the RAMs are read, and each RAM output goes through the bank and row select
and the tag compare before the hit bits and counters are registered into
s2. s2
selects the provider and alternate, forms both SC sums for each direction
and then picks one, compares with ``theta`` and registers the final
directions and meta into s3. The BPU compares them with s2's prediction at
s3.

Return stack
------------

The return stack (``lvf_ras``) predicts the target of a return. It has two
parts. The committed stack holds 32 return addresses and changes only when a
block reaches training, in commit order. The speculative stack holds the
calls that are predicted but not committed, as a linked list of 32 slots,
and changes at s2 and s3. Every FTQ entry's snapshot holds the speculative
pointers before its block, so a redirect restores them in one cycle.

Return stack ports
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``s1_valid``, ``s1_state``, ``full``
     - in, out, out
     - The s1 block, the state before it for its snapshot, and the stall
       for a free slot.
   * - ``s2_valid``, ``s2_action``, ``s2_top``
     - in, in, out
     - The s2 block's push or pop, applied when ``s2_valid`` is high, and
       the top before it.
   * - ``s3_override``, ``s3_action``, ``s3_top``
     - in, in, out
     - The s3 block's push or pop, applied on an s3 override, and the top
       before that block.
   * - ``restart_valid``, ``restart_state``, ``restart_action``
     - in
     - The snapshot of the redirected entry and the redirecting
       instruction's own push or pop.
   * - ``commit_valid``, ``commit_tosw``, ``commit_action``
     - in
     - A training packet applied, its snapshot's slot pointer, and its
       block's push or pop.

An action (``ras_action_t``) is a push flag, a pop flag and the pushed
address. ``lvf_ittage`` takes the s1 block start and histories, returns the
provider of the block at s3 (``s3_provider``), and takes the training
inputs described under `ITTAGE training`_.

Calls and returns
~~~~~~~~~~~~~~~~~

Calls and returns are found from the link-register hints of the ISA. A
register is a link register when it is ``x1`` or ``x5``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``rd``
     - ``rs1``
     - Action
   * - ``jal``
     - link
     - 
     - push
   * - ``jal``
     - not link
     - 
     - none
   * - ``jalr``
     - not link
     - not link
     - none
   * - ``jalr``
     - not link
     - link
     - pop
   * - ``jalr``
     - link
     - not link
     - push
   * - ``jalr``
     - link
     - link, other than ``rd``
     - pop, then push
   * - ``jalr``
     - link
     - the same as ``rd``
     - push

Compressed instructions follow from their expansion. ``c.j`` does nothing.
``c.jr rs1`` pops when ``rs1`` is a link register. ``c.jalr rs1`` writes
``x1``, so it pushes, and it pops then pushes when ``rs1`` is ``x5``.
``c.jal`` does not exist in RV64. A fused ``auipc``/``jalr`` pair is
classified by its ``jalr``, so ``call`` (``auipc ra`` then ``jalr ra, ra``)
pushes and ``tail`` through ``x6`` does nothing.

Predecode sets ``is_call`` for a push and ``is_ret`` for a pop, so a pop then
push has both flags. The pushed address is the PC of the ``jal`` or ``jalr``
plus its length (2 or 4), which for a fused pair is the address after the
pair. A pop then push jumps to the address it pops.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - speculative slots
     - 32 x 57
     - Each slot holds a return address, the slot below it (``nos``, 6
       bits) and whether there is one (``nos_valid``).
   * - ``tosw``
     - 6
     - The next slot to write. Bit 5 counts the passes round the ring.
   * - ``tosr``, ``tosr_valid``
     - 6, 1
     - The slot holding the top, when the top is a speculative push.
   * - ``bos``
     - 6
     - ``tosw`` of the last block that reached training, as its snapshot
       holds it.
   * - ``ssp``
     - 5
     - Speculative depth modulo 32. When the top is not in a live slot it
       is committed stack entry ``ssp``.
   * - ``top``
     - 50
     - The address on top of the speculative stack.
   * - committed stack
     - 32 x 50
     - A ring of return addresses.
   * - ``commit_ptr``
     - 5
     - Index of the committed top.
   * - ``commit_count``
     - 6
     - Valid committed entries, 0 to 32.

A slot ``x`` is live when ``(x - bos) mod 64 < (tosw - bos) mod 64``, which
means that its push was predicted and no younger block has reached training.
A ``tosr`` or ``nos`` pointer counts only while its valid flag is set and the
slot it names is live. Otherwise the entry it stands for is in the committed
stack. At most 32 slots are
live, so no live slot is overwritten and a pointer is never more than 63
slots behind ``tosw``.

Push and pop
~~~~~~~~~~~~

One block does at most one action, at its taken slot 1: a push, a pop, or a
pop then push. The speculative state changes as follows.

.. list-table::
   :header-rows: 1

   * - Action
     - Slots
     - Pointers and top
   * - push ``a``
     - slot ``tosw`` takes ``a``, ``nos = tosr`` and ``nos_valid`` = ``tosr``
       is live
     - ``tosr = tosw`` (valid), ``tosw + 1``, ``ssp + 1``, ``top = a``
   * - pop
     - none
     - When ``tosr`` is live, ``tosr`` and its valid flag take the slot's
       ``nos`` and ``nos_valid``, otherwise ``tosr_valid`` clears.
       ``ssp - 1``. ``top`` becomes the new ``tosr`` slot's address when
       that slot is live, otherwise committed entry ``ssp - 1``.
   * - pop then push ``a``
     - as a pop followed by a push in one step
     - ``ssp`` unchanged, ``top = a``

s2 applies the action of the block in s2 to the current state when s2 is
valid and s3 does not override. The action is found from the taken slot of
the s2 prediction: slot 1, taken, with ``is_call`` or ``is_ret``. A taken
return predicts ``next_pc = top``, the top before its own pop. The FTQ
snapshot written by s1 is the state after the s2 action of the same cycle,
which is the state before the s1 block.

s3 keeps the state before its block. When s3 overrides, the state becomes
that state with the action of the s3 prediction, and a return at s3
predicts the top of that state. Without an override the s2 action stands,
because an action changes only with the taken slot and so with an override.

A restart sets the state from ``restart.snapshot`` and then applies the
redirecting instruction's own action when ``cfi_valid`` and ``cfi_taken``
are set: a pop when ``cfi_is_ret`` is set, then a push of
``cfi_pc + (cfi_is_rvc ? 2 : 4)`` when ``cfi_is_call`` is set. No jump can
precede the redirecting instruction in its block, so the repair is exact. A
flush has ``cfi_valid`` 0 and applies nothing. ``bos`` and the committed
stack are not restored.

Full speculative stack
~~~~~~~~~~~~~~~~~~~~~~

s1 does not enqueue while all 32 slots are live after the s2 action of the
cycle (``tosw - bos`` is 32). The block waits in s1 with its snapshot until
a packet frees a slot. Every enqueued block thus has a free slot at
``tosw`` for its own push, also when a redirect on it pushes, and no
uncommitted push is ever overwritten. ``full`` is high in the cycles in
which s1 is held this way.

Committed stack
~~~~~~~~~~~~~~~

A training packet with ``cfi_valid`` and ``cfi_taken`` set applies the
block's action to the committed stack, in the cycle the packet is applied:

* a pop (``cfi_is_ret``) decrements ``commit_ptr`` and ``commit_count``,
  and leaves ``commit_count`` at 0 when it is 0,
* then a push (``cfi_is_call``) of ``pc + (cfi_is_rvc ? 2 : 4)``, where
  ``pc = start_pc + 2 * cfi_offset``, increments ``commit_ptr``, writes the
  address at the new ``commit_ptr`` and increments ``commit_count`` up to
  32.

Every packet also sets ``bos`` to its snapshot's ``ras_tosw`` (with
``ras_tosw_wrap``), which frees the slots of the pushes of all older blocks.
A block's own push is thus freed by the next packet. Taking ``bos`` from the
snapshot rather than counting committed pushes keeps the slots right when
the prediction and the commit classify one jump differently, for example
after code was changed under a stale FTB entry.

A committed stack deeper than 32 overwrites its oldest entry, and
``commit_count`` stays at 32. The returns past the 32 kept calls find
``commit_count`` at 0 and read stale entries, so they are mispredicted and
resolved by the back end. The committed stack is read by the speculative
side only for a top that is not in a live slot.

Enable
~~~~~~

``cfg.ras`` gates only the return targets at s2 and s3. With it clear, a
return predicts the FTB target. The stack keeps its pushes, pops, repairs,
commits and the full stall while disabled, so it is exact again in the cycle
after it is enabled. The check stage raises its missed-return redirect with
the snapshot's top whatever ``cfg.ras`` holds.

Reset
~~~~~

Reset clears every pointer, ``tosr_valid``, ``top``, ``commit_count`` and
the committed addresses. The speculative slots are not reset, because only
live slots are read.

ITTAGE
------

ITTAGE (``lvf_ittage``) predicts the target of an indirect jump that is not
a return. Three tagged tables hold full targets and are indexed by the block
start with global and path history. The FTB target is the base prediction.
The lookup starts at s1 and ends at s3, where a different target overrides
s2.

ITTAGE tables
~~~~~~~~~~~~~

Each table has 256 entries in a ``lvf_sram_1r1w`` of 256 x 61 bits: a valid
bit, a 9-bit tag, a 2-bit confidence counter and target bits 49:1. The
useful bits, one per entry, are flops.

.. list-table::
   :header-rows: 1

   * - Table
     - History
     - Index (8 bits)
     - Tag (9 bits)
   * - 1
     - none
     - ``pc[8:1] ^ pc[16:9]``
     - ``pc[17:9] ^ pc[26:18]``
   * - 2
     - 4, ``folded_hist.t0[3:0]``
     - ``pc[8:1] ^ pc[16:9] ^ {t0[3:0], t0[3:0]}``
     - ``pc[17:9] ^ pc[26:18] ^ {1'b0, t0[3:0], t0[3:0]}``
   * - 3
     - 21, ``folded_hist.t1``, and path
     - ``pc[8:1] ^ pc[16:9] ^ t1.index[7:0] ^ {6'b0, t1.index[9:8]}
       ^ path_hist[7:0]``
     - ``pc[17:9] ^ pc[26:18] ^ t1.tag ^ {t1.alt_tag, 1'b0}``

Table 1 has no history, so it holds the one target of a jump whose target
the FTB cannot store. ``t0[0]`` is the youngest branch outcome.
``pc`` is the block start and the histories are those before the block, as
its snapshot holds them.

Lookup
~~~~~~

s1 reads the three tables at the indices of the s1 block in every cycle in
which s1 is valid. In s2 each table's entry hits when it is valid and its
tag matches, and the hit of the highest table is the provider. The
provider's table, counter and target are registered into s3 with the block.
Between the SRAM output and that register there is one tag compare, the
provider select and the wrapper's row mux.

s3 uses the provider target when ``cfg.ittage`` is set, the provider is
valid, and the s3 prediction ends taken at slot 1 with kind ``jalr`` and
``is_ret`` clear. It then overrides when the target differs from s2's. Any
provider is used, whatever its counter holds.

ITTAGE meta
~~~~~~~~~~~

``ittage_meta`` (``ITTAGE_META_W``, 54 bits) holds, from bit 0 up:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``provider``
     - 2
     - 0 none, or the table that hit
   * - ``ctr``
     - 2
     - the provider's counter
   * - ``target``
     - 49
     - the provider's target bits 49:1
   * - ``used``
     - 1
     - s3 predicted the provider's target

ITTAGE training
~~~~~~~~~~~~~~~

ITTAGE trains once for each packet with ``cfi_valid``, ``cfi_taken``,
``cfi_kind`` ``jalr`` and ``cfi_is_ret`` clear, in the cycle the packet is
applied. The indices and tags are computed again from ``start_pc`` and
``snapshot``. The actual target is ``cfi_target``.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - provider, its target right
     - Write the entry with the counter incremented up to 3. Set its useful
       bit unless the FTB target was right too (``old_hit``, slot 1 valid at
       ``cfi_offset``, and its target equal to ``cfi_target``).
   * - provider, its target wrong, counter above 0
     - Write the entry with the counter decremented. Clear its useful bit.
   * - provider, its target wrong, counter 0
     - Write the entry with the actual target. Clear its useful bit.
   * - ``mispredict`` set, and no provider or a provider below table 3
     - Allocate in the lowest table above the provider whose useful bit at
       its index is clear: valid, tag, counter 0, the actual target, useful
       clear. When every such bit is set, clear them all instead.

A provider update and an allocation go to different tables, so each table
writes at most once per packet. A write and the s1 read of the same entry in
one cycle return the old entry.

The init walk writes every entry of the three tables with ``valid`` 0 in the
256 cycles of the FTB walk, and reset clears the useful bits.

``cfg.ittage`` gates only the s3 target. The tables train while disabled.

How the back end sees these targets
-----------------------------------

A return or an indirect jump predicted taken ends its block, and the
block's ``pcr_next_pc`` at the PC read ports is its predicted target: the
return stack's top, the ITTAGE target or the FTB target, as s3 left it.
The back end compares its computed target with it and sends a mispredict
redirect when they differ. A return that was not predicted is redirected by
the check stage to the snapshot's top (see the IFU's document, Check stage),
so its entry then shows that target.
Initialization
--------------

After reset the BPU walks the 256 rows of the FTB in 256 cycles, writing
every way of both banks with ``valid`` 0. In the same cycles it sets the
bimodal counters to 2, four entries per cycle, and clears the FTB
replacement state and writes every ITTAGE entry with ``valid`` 0. The NLP
and uBTB valid bits, the NLP useful bits, the uBTB replacement state, the
pending uBTB write, the 512 history bits, the ITTAGE useful bits and the
return stack (see `Return stack`_) are reset. The same walk clears the
TAGE-SC tables (see `TAGE-SC initialization`_). ``init_done`` rises after the last row. In the first cycle in which
``init_done`` is high and ``start`` is or has been high, s0 takes
``boot_pc`` with all history zero, and the block is offered to the FTQ from
the next cycle.
``update.ready`` is low until ``init_done``, and ``enq_valid`` until that
first block.

Configuration
-------------

``cfg.nlp`` and ``cfg.ubtb`` act on the s1 lookups of the cycle in which they
are seen. A disabled table still trains and keeps its entries. With both off,
s1 predicts every block not taken and s2 overrides every taken block.
``cfg.tage`` and ``cfg.sc`` act on the block in s2 in the cycle in which they
are seen (see `Final direction`_). With ``cfg.tage`` off, s3 takes the
bimodal directions, which are s2's, so s3 never overrides for a direction.
``cfg.ras`` acts on the s2 and s3 return targets and ``cfg.ittage`` on the s3
indirect target of the cycle in which they are seen, and both tables keep
working while disabled.

Timing
------

The clock is 333 MHz at the slow corner. These paths are the longest by
design:

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
   * - s1 loop
     - s1 PC, uBTB compare (32 x 20 bits) and select, region mux, slot
       select, s0 priority mux, FTB bank and set address. The history follows
       the same loop: the buffer reads for ``hist_oldest`` start at the s1
       pointer in parallel with the lookup, and only the final choice of
       fold waits for the prediction.
   * - s2 override
     - s2 entry and counters, slot select, fall-through add (6 bits),
       compare with the s1 prediction, s0 mux, FTB address. The return
       stack's top is compared with the s1 target beside the FTB
       prediction, and the taken slot selects which comparison counts.
   * - s1 snapshot
     - s2 slot select, push or pop, the slot below the top (two reads of
       the slot array from registers, in parallel), FTQ snapshot write.
   * - ITTAGE read
     - SRAM output, three 9-bit tag compares, provider select, s3
       registers. The s1 index is an XOR of registers.
   * - s3 override
     - s3 registers, compare with s2, s0 mux, FTB address. The return and
       ITTAGE targets are compared from registers beside the direction, and
       the taken slot selects which comparison counts.
   * - restart
     - ``ftq.restart`` fields, offset compares, fold update, s0 mux.
   * - FTB read
     - SRAM output, 8 tag compares, one select, region mux, s2 registers.
   * - TAGE address
     - The s1 loop up to the s0 start and history, the start term and each
       table's history term apart, then one XOR per bank to the address pins
       of its macro.
   * - TAGE read
     - RAM output, bank and row select, tag compare, s2 registers.
   * - TAGE-SC s2
     - Provider and alternate select, both SC sums, the pick by the TAGE
       direction, threshold compare, final select, s3 registers.
   * - training
     - Held packet, target region subtract and compare for the stored
       entry, and in parallel the recent-write compares (16 x 48 bits) and
       the pseudo-LRU read, way select, write buffer entry. In TAGE, the
       recent useful compares (8 x 10 bits per table), the useful select and
       the allocation choice before the write register.
   * - uBTB replacement
     - s2 override or FTQ ``enq_ready``, s1 touch, select of the prepared
       pseudo-LRU state and victim, uBTB write register.

The region bases (start PC plus and minus one region, and the line
increment) are computed from the stage register in parallel with the
lookups, so no stage holds more than one add in series.

The uBTB victim of a fill depends on the s1 touch, and the touch is known
only once the s2 override and ``enq_ready`` have settled. The uBTB therefore
builds the next pseudo-LRU state and the victim both with and without the s1
touch, and the touch selects between them. Because the write is registered
(see `uBTB write`_), the touch reaches 36 flops rather than the write enables
of all 32 entries. The lookup's own touch is applied from the one-hot match,
without encoding the way. The victim after that touch always lies in the
half of the tree away from the hit, which the touch leaves alone, so the
victims of both halves are walked from the registered state and the hit
picks one.

The FTB read address of a bank goes to the twelve macros of its four ways.
Each way has its own address mux, so that no gate at the end of the s1 loop
drives more than the three macros of one way. The muxes of a bank are equal,
and synthesis would merge them into one gate. To avoid that, the s0 index
(``rd_index``) and the bank selects (``bank_read``) carry the ``keep``
attribute and each way's address (``sram_addr``) carries ``dont_touch``. If
you synthesize with a tool that ignores these attributes, check that each
way still has its own address driver.

The TAGE read address is split the same way. The start term
(``s0_pc_term``) and the row bits of each table's history term
(``s0_hist_row``) carry ``keep``, and each bank XORs them into its own
address (``raddr``, under ``dont_touch``), because one gate that drives the
address pins of four macros is too slow at the end of the s1 loop.

Checks
------

``lvf_bpu_checker`` is bound to ``lvf_bpu`` by ``lvf_bpu_bind`` and
asserts:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - enqueue
     - No ``enq_valid`` with ``kill`` or an override, none before
       ``init_done``, and every enqueue refills s1 from s0, so a block is
       enqueued once.
   * - waiting block
     - A block waiting in s1 keeps its start PC and snapshot.
   * - s2 and s3 pointers
     - ``s2_valid`` names the entry enqueued in the previous cycle, and
       ``s3_valid`` the entry s2 held in the previous cycle without a
       ``kill``.
   * - overrides
     - An override only with its stage valid, and no s2 override with an s3
       override.
   * - restart
     - ``restart.valid`` only in the cycle after ``kill``.
   * - no update dropped
     - A packet is accepted only into a free or leaving slot, an accepted
       packet is held until applied, and ``update.ready`` is low only while
       the held packet waits for a full buffer.
   * - write buffers
     - No FTB write enters a full buffer.
   * - uBTB tags
     - No two valid uBTB entries hold the same tag, and the uBTB write
       register is valid only in a cycle that follows a training cycle.
   * - one way per block
     - No FTB write of a valid entry names a set in which another way
       already holds, or is about to hold, the same tag. The checker keeps
       the tags of every way as the writes leave them. A write is made only
       for a training packet with ``ftb_write``.
   * - no empty block
     - Every prediction at ``enq_valid``, ``s2_valid`` and ``s3_valid`` is
       taken or has a ``fall_through`` other than 0.
   * - known controls
     - ``enq_valid``, ``s2_valid``, ``s2_override``, ``s3_valid``,
       ``s3_override`` and ``update.ready`` are never unknown out of reset.

``lvf_tage_sc_checker`` is bound to ``lvf_tage_sc`` by ``lvf_tage_sc_bind``
(list ``rtl/chk/tage_chk.f``, which the BPU checker list includes) and
asserts:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - walk
     - No lookup and no training while ``init_valid`` is high.
   * - writes
     - A tagged or SC table write only in the cycle after a packet.
   * - meta without a hit
     - ``provider`` and ``ctr`` are 0 in a slot's meta when no table hit.
   * - threshold counter
     - ``tc`` stays between -31 and 31 between packets.
   * - known directions
     - ``s3_taken`` is known two cycles after ``s1_advance``.

``lvf_ras_checker`` is bound to ``lvf_ras`` by ``lvf_bpu_bind`` and
asserts:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - live slots
     - ``tosw - bos`` is at most 32 in every cycle, and ``bos`` moves only
       forward and only when a packet is applied.
   * - no overwrite
     - No push writes a live slot.
   * - full stall
     - No enqueue while ``full`` is high.
   * - committed count
     - ``commit_count`` stays within 0 to 32 and moves by at most one per
       packet.
   * - snapshot
     - The state at s2 equals the snapshot that s1 wrote for the block.

``lvf_ittage_checker`` is bound to ``lvf_ittage`` and asserts that no table
is written twice in a cycle and that the s3 override uses a valid provider.

Observation for verification
----------------------------

A testbench reads the committed return stack through these names inside
the ``lvf_bpu`` instance (``u_bpu`` in ``lvf_top``). Every one is a register
or is decoded from registers, and none of them changes while ``rst_n`` is
low.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - ``u_ras.commit_count_q``
     - 6
     - Valid committed entries, 0 to 32.
   * - ``u_ras.commit_ptr_q``
     - 5
     - Index of the committed top.
   * - ``u_ras.commit_stack_q``
     - 32 x 50
     - The committed ring, an unpacked array ``[32]`` of 50-bit addresses.
       Entry ``k`` from the top (``k`` = 0 is the top) is
       ``commit_stack_q[(commit_ptr_q - k) mod 32]``, defined for
       ``k < commit_count_q``.
   * - ``u_ras.commit_push``, ``u_ras.commit_push_addr``
     - 1, 50
     - A committed push of that address is applied in this cycle.
   * - ``u_ras.commit_pop``
     - 1
     - A committed pop is applied in this cycle. With ``commit_push`` in
       the same cycle it is the pop of a pop then push.
   * - ``u_ras.full``
     - 1
     - s1 is held because the speculative stack has no free slot.

Each committed block whose end is a taken call or return gives exactly one
cycle with ``commit_push`` or ``commit_pop`` or both, in commit order, some
cycles after its last op commits. The registers show the result from the
next cycle on. Blocks without a call or return give no event.

To check the stack, keep the architectural call stack ``S`` from the
committed trace, classifying each ``jal`` and ``jalr`` by the table in
`Calls and returns`_ (a pop of an empty ``S`` does nothing), and a count
``v`` that starts at 0 and that each push sets to ``min(v + 1, 32)`` and each
pop to ``max(v - 1, 0)``. Match the events in order against the calls and
returns of the trace. After each event, ``commit_count_q`` equals ``v``,
entry ``k`` equals the ``k``-th address from the top of ``S`` for every
``k < v``, and ``commit_push_addr`` equals the pushed address. A reset
empties the stack, ``S`` and ``v``.

Limitations
-----------

* A fill is dropped when more than 16 writes of its FTB bank happen between
  the block's lookup and its training, so cold code with a stalled back end
  takes more than one pass to reach the FTB.
* Jump targets more than one 8 MiB region away (``jalr`` only) are
  predicted only by ITTAGE, so they mispredict until ITTAGE holds them and
  whenever ITTAGE is disabled.
* The return stack keeps 32 calls. Returns past the 32 most recent calls of
  a deeper chain mispredict, because entries are not shared by repeated
  pushes of one address.
* A block whose FTB entry has a not-taken branch costs an s2 override unless
  the NLP or uBTB holds it, because the history must shift its bit.

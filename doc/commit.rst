Commit and update unit
======================

The commit unit (``lvf_commit``) takes committed fetch blocks from the head of
the FTQ, builds the new or updated FTB entry of each block and sends one
training packet per block to the BPU. It is a three-stage pipeline that takes
one block per cycle and sends one packet per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - take
     - ``lvf_commit``
     - Register the FTQ head and assert ``head_consume``.
   * - decode
     - ``lvf_commit_decode``
     - Find the block's end and its control-flow instruction, read the
       predecode results and choose the entry to start from.
   * - build
     - ``lvf_ftb_entry_gen``
     - Merge the taken control-flow instruction into the entry and register
       the training packet.

A block taken in cycle n is presented on the update port in cycle n+3. A
stage moves on when the next stage is empty or moving, so the pipeline holds
at most three blocks and never inserts a bubble.

Handshakes
----------

The unit asserts ``head_consume`` in a cycle where ``head_valid`` is high and
either the block has no ops (``head_has_ops`` low) or the take stage can load.
A block without ops is consumed in the cycle it appears and produces no
packet. Every block with ops produces exactly one packet, in commit order.

The packet is held unchanged while ``bpu.valid`` is high and ``bpu.ready`` is
low. While ``bpu.ready`` is high the pipeline never stalls, so
``head_consume`` follows ``head_valid``. When ``bpu.ready`` stays low, three
blocks with ops fill the pipeline and ``head_consume`` stays low for the next
block with ops. Note that ``head_consume`` depends on ``bpu.ready`` in the same
cycle, through a short chain of gates.

Block end
---------

The unit first decides which parcels of the block executed and which
control-flow instruction (cfi) ended it. The resolution fields describe the
last redirect on the entry, and the mispredict bit at the resolved offset
tells a mispredict or IFU redirect from a flush.

.. list-table::
   :header-rows: 1

   * - Condition
     - Parcels executed
     - End cfi
   * - ``head_resolved`` and ``head_mispredict[resolved_offset]``
     - up to and including ``resolved_offset``
     - at ``resolved_offset``, taken ``resolved_taken``, target
       ``resolved_target``
   * - ``head_resolved`` without the mispredict bit (flush)
     - before ``resolved_offset``
     - none
   * - not resolved, ``pred.taken``
     - up to and including ``pred.taken_offset``
     - at ``pred.taken_offset``, taken, target ``pred.next_pc``
   * - not resolved, not taken
     - before ``pred.fall_through``
     - none

The end cfi is valid only when the predecode results show a control-flow
instruction starting at its offset. Its kind, call, return and RVC bits come
from the predecode results at that offset.

A fused ``auipc``/``jalr`` pair at parcel p (``pd.fused_jump[p]``) is read as
a ``jalr`` starting at parcel p + 2. Its call and return bits may be given at
either parcel, and ``pd.is_rvc[p + 2]`` gives its size. The FTQ has already
mapped a redirect on the pair to p + 2.

FTB entry build
---------------

The unit rebuilds the entry from the predecode results when the FTB missed
(``head_ftb_hit`` low) or the check stage found a false hit. Otherwise it
updates the entry as predicted (``head_ftb_entry``). Slot 0 holds only a
conditional branch, slot 1 a branch or a jump, and valid slots are kept in
offset order.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
   * - Rebuild, start
     - The first jump (``jal`` or ``jalr``) among the executed parcels goes in
       slot 1. A ``jal`` takes ``pd.jal_target`` when ``pd.jal_offset`` names
       it, and otherwise, like a ``jalr``, the target of a taken end cfi at the
       same offset. A jump without a known target is left out.
       ``fall_through`` is 16.
   * - Rebuild, taken branch
     - A taken end cfi that is a conditional branch is added with its target,
       as on an update.
   * - Update, taken cfi already in a slot
     - The slot takes the kind, RVC, call and return bits of the predecode
       results and the cfi's target. A return keeps its stored target, which
       the return stack overrides.
   * - Update or rebuild, new taken cfi
     - The taken end cfi is inserted in offset order.
   * - Slot over a cfi of the other kind
     - A slot at the end cfi's offset whose kind differs (branch against
       jump) is dropped, whether the cfi was taken or not. A taken cfi then
       takes its place as a new one.
   * - Jump in the list
     - A jump always ends the block, so anything after it is dropped.
   * - Three in the list
     - The two earliest are kept and the latest is evicted.
       ``fall_through`` becomes the evicted offset, so the block ends before
       it.
   * - Jump placed by this build
     - ``fall_through`` is the parcel after the jump: offset plus 1 for an
       RVC jump, plus 2 otherwise (17 for a 4-byte jump at parcel 15).
   * - Otherwise
     - ``fall_through`` keeps its old value.
   * - ``always_taken``
     - Set on a newly inserted branch, cleared on a branch slot that executed
       and was not taken, unchanged otherwise. Jump slots built here carry 0.
   * - ``valid``
     - Set when at least one slot is valid.

A block that simply runs to its 32 bytes keeps ``fall_through`` 16, also when
its last op starts at parcel 15 and spills into the next block. A slot that
ends up unused keeps its old contents with ``valid`` cleared.

A built entry never has a ``fall_through`` of 0, which would describe a block
that ends at its own start. A predicted entry with 0 is read as 16 before the
build, as the FTB decode reads it. An evicted slot lies after the two kept
ones, at parcel 2 or later, and the parcel after a jump is 1 or later, so no
rule of the table above can produce 0. The commit checker
asserts this on every packet.

``ftb_write`` is set when the entry should be written:

.. list-table::
   :header-rows: 1

   * - Case
     - ``ftb_write``
   * - Miss
     - the new entry is valid
   * - False hit
     - always, so a bad entry is either replaced or removed (written with
       ``valid`` 0)
   * - Hit
     - the new entry differs from ``head_ftb_entry`` in any bit

Training packet
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``start_pc``
     - ``head_pred.start_pc``
   * - ``snapshot``, ``meta``, ``pred``
     - ``head_snapshot``, ``head_meta``, ``head_pred``, unchanged
   * - ``old_hit``, ``old_entry``
     - ``head_ftb_hit``, ``head_ftb_entry``, the entry as predicted
   * - ``new_entry``, ``ftb_write``
     - the built entry and its write flag, as above
   * - ``br_valid[k]``
     - slot k of ``new_entry`` is a valid conditional branch among the
       executed parcels
   * - ``br_taken[k]``
     - ``br_valid[k]`` and slot k is the taken end cfi
   * - ``cfi_valid``
     - the block ends at a cfi with a known outcome (see "Block end")
   * - ``cfi_taken``
     - the cfi was taken. It is 0 only for a branch that resolved not taken,
       so the block's taken cfi is the one with ``cfi_valid`` and
       ``cfi_taken`` both set
   * - ``cfi_offset``, ``cfi_target``
     - offset and target of the end cfi
   * - ``cfi_kind``, ``cfi_is_call``, ``cfi_is_ret``, ``cfi_is_rvc``
     - predecode results at ``cfi_offset``
   * - ``mispredict``
     - any bit of ``head_mispredict``
   * - ``false_hit``
     - ``head_false_hit``

A branch that was evicted from the entry, or a taken cfi that was evicted
itself, shows only through the ``cfi_*`` fields.

Limitations
-----------

The update starts from the entry as it was predicted. When two blocks with
the same start PC are in flight and both change the entry, the second update
does not see the first and overwrites it. When both missed, both packets ask
for a fill, and the BPU writes the second into the way that the first took,
or drops it when it cannot tell (see the branch prediction unit's document,
section Repeated misses).

Checks
------

``lvf_commit_checker`` is bound to ``lvf_commit`` and asserts:

* ``head_consume`` only with ``head_valid``, a block without ops consumed at
  once, and ``head_consume`` whenever ``head_valid`` and ``bpu.ready`` are
  both high,
* consumed pointers that follow each other,
* one packet per consumed block with ops, in order (matched by start PC), at
  most three blocks in flight and a packet within three cycles,
* a packet held while stalled,
* ``br_taken`` within ``br_valid``, at most one taken branch and only with a
  taken cfi, slot 0 never a jump, an entry written with ``valid`` 0 only over
  a hit, and an unwritten hit entry left unchanged,
* a built entry whose ``fall_through`` is never 0.

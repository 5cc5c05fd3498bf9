Commit and update unit
======================

The commit unit (``lvf_commit``) takes committed blocks from the FTQ head,
builds each block's FTB entry and sends one training packet per block to the
BPU, one block per cycle. A block taken in cycle n is on the update port in
cycle n + 3.

The take stage (``lvf_commit``) registers the head, decode
(``lvf_commit_decode``) finds the block end, its cfi and the starting entry,
and build (``lvf_ftb_entry_gen``) merges the taken cfi and registers the
packet.

Handshakes
----------

A stage moves when the next is empty or moving. ``head_consume`` is asserted
with ``head_valid`` when the take stage can load or the block has no ops
(``head_has_ops`` low), which gives no packet. Every block with ops gives one
packet, in order, held while ``bpu.ready`` is low. ``head_consume`` depends
on ``bpu.ready`` in the same cycle.

Block end
---------

The resolution fields give the last redirect on the entry.

=============================================== =================================== ============================================
Condition                                       Parcels executed                    End cfi
=============================================== =================================== ============================================
``head_resolved`` and                           to ``resolved_offset`` inclusive    at ``resolved_offset``, taken
``head_mispredict[resolved_offset]``                                                ``resolved_taken``, target ``resolved_target``
``head_resolved``, no mispredict bit (flush)    before ``resolved_offset``          none
not resolved, ``pred.taken``                    to ``pred.taken_offset`` inclusive  at ``pred.taken_offset``, taken, target
                                                                                    ``pred.next_pc``
not resolved, not taken                         before ``pred.fall_through``        none
=============================================== =================================== ============================================

The end cfi is valid only when predecode shows a cfi starting at its offset,
and its kind, call, return and RVC bits come from predecode at that offset.
A fused ``auipc``/``jalr`` pair at parcel p (``pd.fused_jump[p]``) reads as a
``jalr`` at parcel p + 2, with call and return bits from either parcel and
size from ``pd.is_rvc[p + 2]``. The FTQ has already mapped a redirect on the
pair to p + 2.

FTB entry build
---------------

The entry is rebuilt from predecode when the FTB missed (``head_ftb_hit``
low) or the check stage found a false hit, and otherwise updated from
``head_ftb_entry``, read with a stored ``fall_through`` of 0 as 16. Slot 0
holds only a conditional branch, slot 1 a branch or jump, in offset order.

===================================== =====================================================
Case                                  Rule
===================================== =====================================================
rebuild                               The first executed jump goes in slot 1, a ``jal``
                                      with ``pd.jal_target`` when ``pd.jal_offset`` names
                                      it, else with the target of a taken end cfi at its
                                      offset, else left out. ``fall_through`` is 16.
taken cfi already in a slot           The slot takes the predecode kind, RVC, call and
                                      return bits and the cfi's target. A return keeps
                                      its target.
new taken cfi                         Inserted in offset order (a branch on a rebuild too).
slot over a cfi of the other kind     Dropped, taken or not. A taken cfi then counts as
                                      new.
jump in the list                      Everything after it is dropped.
three in the list                     The latest is evicted and ``fall_through`` becomes
                                      its offset, or the offset of its ``auipc`` when it
                                      is the taken jump of a fused pair past parcel 2.
jump placed by this build             ``fall_through`` is its offset plus 1 (RVC) or 2.
otherwise                             ``fall_through`` is unchanged.
``always_taken``                      Set on a new branch, cleared on an executed
                                      not-taken branch slot, else unchanged. 0 on jump
                                      slots built here.
``valid``                             Set when a slot is valid.
===================================== =====================================================

A block that runs to its 32 bytes keeps ``fall_through`` 16, even when its
last op spills into the next block. An unused slot keeps its contents with
``valid`` cleared.

``ftb_write`` is set on a miss when the new entry is valid, always on a false
hit (so the entry is replaced or written with ``valid`` 0), and on a hit when
the new entry differs from ``head_ftb_entry``.

Training packet
---------------

============================================= ============================================================
Field                                         Value
============================================= ============================================================
``start_pc``                                  ``head_pred.start_pc``
``snapshot``, ``meta``, ``pred``              ``head_snapshot``, ``head_meta``, ``head_pred``
``old_hit``, ``old_entry``                    ``head_ftb_hit``, ``head_ftb_entry``
``new_entry``, ``ftb_write``                  The built entry and its write flag.
``br_valid[k]``                               Slot k of ``new_entry`` is a valid branch among the executed
                                              parcels.
``br_taken[k]``                               ``br_valid[k]`` and slot k is the taken end cfi.
``cfi_valid``                                 The block ends at a cfi with a known outcome.
``cfi_taken``                                 The cfi was taken (0 only for a branch resolved not taken).
``cfi_offset``, ``cfi_target``                Offset and target of the end cfi.
``cfi_kind``, ``cfi_is_call``,                Predecode results at ``cfi_offset``.
``cfi_is_ret``, ``cfi_is_rvc``
``mispredict``                                Any bit of ``head_mispredict``.
``false_hit``                                 ``head_false_hit``.
============================================= ============================================================

An evicted branch or taken cfi shows only in the ``cfi_*`` fields.

Limitations
-----------

The update starts from the entry as predicted, so of two in-flight blocks
with one start PC that both change the entry, the second overwrites the
first. Two misses both ask for a fill (see the branch prediction unit's
document, Repeated misses).

A jump slot that is evicted by a taken cfi before it did not execute, so the
block has no predecode at its parcel. When it is the jump of a fused pair,
``fall_through`` is set at the jump, so the next block predicted not taken to
the pair takes a cut end after it, and that false hit rebuilds the entry.
``top_pair_split_end`` reaches this case.

Checks
------

``lvf_commit_checker``, bound to ``lvf_commit``, asserts the handshake and
ordering rules above (matched by start PC, at most three blocks in flight, a
packet within three cycles), at most one taken branch and only with a taken
cfi, slot 0 never a jump, a write with ``valid`` 0 only over a hit, an
unwritten hit entry unchanged and no built ``fall_through`` of 0.

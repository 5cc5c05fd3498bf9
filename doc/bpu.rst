Branch prediction unit
======================

The branch prediction unit (``lvf_bpu``) writes one fetch block per cycle
into the FTQ through a four-stage overriding pipeline. s1 predicts from the
next-line predictor (NLP) and micro-BTB (uBTB), s2 from the fetch target
buffer (FTB), bimodal table and return stack, and s3 from TAGE-SC, the local
predictor and ITTAGE.

Structure
---------

``lvf_bpu`` holds four tops, each synthesized and laid out on its own, and
connects them by named ports.

===================== ========================================================
Top                   Content
===================== ========================================================
``lvf_bpu_core``      s0 to s2 control, NLP, uBTB, bimodal table, history,
                      return stack, local history, s3 resolution
                      (``lvf_bpu_s3``) and the training hold
                      (``lvf_bpu_train``)
``lvf_ftb``           FTB, its write buffers and replacement
``lvf_tage_sc``       TAGE and the statistical corrector
``lvf_ittage``        ITTAGE
===================== ========================================================

Every signal from TAGE-SC and ITTAGE to the core leaves a register. The
FTB's write buffer full flags are compares of its fill counts, and its s1
match enters the core's s2 registers directly.
The core drives the s0 lookup (``s0_valid``, ``s0_pc``, ``s0_hist``) from
its s0 select, which closes the one-cycle prediction loop.

Ports
-----

=============================================================== =========================
Port                                                            Dir
=============================================================== =========================
``clk``, ``rst_n``, ``boot_pc``, ``start``, ``cfg``             in
``init_done``                                                   out
``ftq``                                                         ``lvf_bpu_ftq_if.bpu``
``update``                                                      ``lvf_bpu_update_if.bpu``
=============================================================== =========================

Pipeline
--------

s0, the input side of the s1 registers, drives the FTB and TAGE read
addresses from the first valid of ``ftq.restart``, an s3 override, an s2
override, the enqueuing s1 prediction and ``boot_pc``. ``ftq.kill`` keeps
blocks out of s1 and clears s1 to s3 at the cycle's end, without gating
``s2_valid`` and ``s3_valid``.

s1 raises ``enq_valid`` while it holds a block and no ``kill``, override or
stall, and the block moves to s2 on ``enq_ready``, its ``enq_ptr`` becoming
``s2_ptr`` and ``s3_ptr``. s2 and s3 never stall. A waiting block keeps its
start and snapshot, but its prediction follows training writes to its NLP or
uBTB entry.

Overrides
~~~~~~~~~

s2 overrides (``s2_override``) when its ``taken``, ``next_pc``,
``taken_offset`` (if taken) or shifted history bits differ from s1's, drops
the s1 block and restarts s0 at its ``next_pc`` with the history after it.
s3 does likewise against s2 (``s3_override``, ``s2_valid`` low).

Predictions
-----------

Each stage writes a whole ``block_pred_t``, with
``next_pc = start_pc + 2 * fall_through`` when not taken.

========================= ===================================== ================ ====================
Source                    Prediction                            ``fall_through`` History bits
========================= ===================================== ================ ====================
s1 uBTB hit               entry and its counters                entry            predicted slots
s1 NLP taken entry        taken at stored offset and target     16               ``br_before`` 0s, then 1 with ``taken_is_br``
s1 NLP fall-through entry not taken                             stored           0, or 00 with ``taken_is_br``
s1 miss, s2 FTB miss      not taken                             16               none
s2 FTB hit                entry and bimodal counters            entry            predicted slots
s3 FTB hit                entry, final directions and targets   entry            predicted slots
s3 FTB miss               s2's                                  s2's             s2's
========================= ===================================== ================ ====================

s1 uses a uBTB hit with ``cfg.ubtb``, else an NLP hit with ``cfg.nlp``.
``ftb_hit`` and the slots come from a uBTB or FTB hit, else 0. The block ends
at its first taken slot, a valid jump or a branch with ``always_taken`` or a
counter of 2 or more. A taken slot 1 with ``is_ret`` takes the return stack's
top at s2 and s3 with ``cfg.ras``, else the FTB target. ``s2_ftb_entry`` and
``s3_ftb_entry`` are the decoded entry with invalid slots zeroed, or zero, and
a stored ``fall_through`` of 0 decodes as 16.

``s3_meta`` holds ``nlp_hit`` (with ``cfg.nlp``), ``ubtb_hit`` (s1 used
it), ``ftb_hit``, ``ftb_way``, ``ftb_stamp``, ``bim_ctr``,
``tage_meta``, ``sc_meta``, ``ittage_meta`` and ``local_meta``.

Tables
------

======== ============================= =============================== ====================================
Table    Size                          Index                           Tag
======== ============================= =============================== ====================================
NLP      128, direct mapped            ``pc[11:5] ^ pc[18:12]``        ``{pc[4:1], pc[22:12]}``
uBTB     32, fully associative         none                            ``pc[20:1] ^ pc[39:21] ^ pc[49:40]``
FTB      2 banks x 256 sets x 4 ways   bank ``pc[5]``, set             ``{pc[49:14], pc[4:1]}``
                                       ``pc[13:6] ^ pc[21:14] ^
                                       pc[4:1]``
bimodal  1,024 x 2 two-bit counters    ``pc[10:1] ^ pc[20:11]``        none
======== ============================= =============================== ====================================

``pc`` is the block start, and short terms are zero-extended. All but the
FTB are flops. The uBTB and each FTB set use pseudo-LRU. Each FTB bank and
way is a 256 x 102 ``lvf_sram_1rw``, s0 reads one bank, and s1 registers
its lowest matching way.

A target is kept as low bits and a region giving its upper bits from the
start's: 0 same, 1 plus one, 2 minus one, 3 far (the start's in the
FTB and uBTB, a fall-through entry in the NLP). Slot 0 keeps
``target[12:1]`` with 8 KiB regions (``pc[49:13]``), slot 1 and the NLP
``target[22:1]`` with 8 MiB regions (``pc[49:23]``).

FTB entry
~~~~~~~~~

=================================================================== ======================
Field                                                               Bits
=================================================================== ======================
``valid``, ``tag``, ``fall_through`` (1 to 17)                      1, 40, 5
slot 0 (branch): ``valid``, ``offset``, ``is_rvc``,                 1, 4, 1, 1, 12, 2
``always_taken``, ``target_low``, ``region``
slot 1: ``valid``, ``offset``, ``is_rvc``, ``kind``, ``is_call``,   1, 4, 1, 2, 1, 1, 1,
``is_ret``, ``always_taken``, ``target_low``, ``region``            22, 2
=================================================================== ======================

A uBTB entry has these fields with its own tag and two 2-bit counters.

NLP entry
~~~~~~~~~

======================= ====== ========================== ===========================
Field                   Bits   Taken entry                Fall-through
======================= ====== ========================== ===========================
``valid``, ``useful``,  1, 1,
``tag``                 15
``offset``              4      taken instruction          ``fall_through``, 0 is 16
``is_rvc``              1      taken is compressed        0
``br_before``           1      a not-taken branch before  1
``taken_is_br``         1      taken is a branch          two not-taken branches
``target_low``,         22, 2  as slot 1                  0, 3
``region``
======================= ====== ========================== ===========================

History
-------

A bit is written to the 512-bit global buffer at ``ghist_ptr``, which
increments. A taken block sets the 16-bit
``path_hist = (path_hist << 1) ^ start_pc[16:1] ^ taken_offset``.

A block shifts in a bit per branch slot up to the taken one (1 if taken),
none for jumps.

Length L folds into W bits as ``fold[i mod W] ^= h[i]`` for i below L,
``h[0]`` the youngest. A shift flips bit ``(L - 1) mod W`` with the leaving
bit, rotates left by one and XORs the new bit into bit 0. ``folded_hist``
holds ``t0``, the 8 newest bits (``t0[i] = h[i]``), and ``t1`` to ``t3``
for lengths 21, 55 and 144, with folds ``index`` (10), ``tag`` (9)
and ``alt_tag`` (8).

Snapshot
~~~~~~~~

``enq_snapshot`` is the state before the block: ``ghist_ptr``,
``path_hist``, ``folded_hist``, ``hist_oldest`` (per length L
``ghist[ptr - L]`` and ``ghist[ptr - L + 1]`` in bits 0 and 1), ``ras_ssp``,
``ras_tosr`` and ``ras_tosw`` (bits 4:0), ``ras_tosr_wrap`` and
``ras_tosw_wrap`` (bit 5), ``ras_tosr_valid``, ``ras_top``, ``ras_sctr`` (5,
zero) and ``local_ptr`` (entry e's ``spec_ptr`` in bits ``6e + 5:6e``).

Restore
~~~~~~~

A restart rebuilds its block's bits for s0 in its cycle: a 0 for each slot
of ``restart.pred`` with ``slot_valid`` and ``slot_offset`` below
``restart.cfi_offset`` (jumps included, whatever ``cfi_valid``), then
``cfi_taken`` when ``cfi_valid`` is set and ``cfi_kind`` is a branch, at
most two bits. ``path_hist`` takes the block at ``cfi_offset`` with
``cfi_valid`` and ``cfi_taken``. Restores read ``hist_oldest``, because the
buffer is written a cycle after its block leaves s0.

Training
--------

An accepted packet is held one cycle and applied to every table as it leaves.
``update.ready`` is low before ``init_done`` and while the held packet writes
an FTB bank whose buffer is full. The block's FTB entry is ``new_entry`` with
``ftb_write``, else ``old_entry`` with ``old_hit``, and it ended taken with
``cfi_valid`` and ``cfi_taken``.

* FTB: ``ftb_write`` writes ``new_entry`` at ``start_pc``, in way
  ``meta.ftb_way`` with ``old_hit``, else by `Repeated misses`_, and
  touches it after an s2 hit's touch.
* Bimodal: each ``br_valid`` counter steps toward ``br_taken``, also for
  back-to-back packets.
* uBTB: a tag hit steps its ``br_valid`` counters likewise and takes the
  FTB entry if any. Else, when the NLP asks (or ``cfg.nlp`` is off
  and the block ended taken) and the FTB entry's slot 1 region is not far,
  the pseudo-LRU victim takes it with counters of 2, or 1 for a not-taken
  branch. The hit or fill is touched after the s1 touch and written next
  cycle from a register that the next packet sees, so a fill of cycle t hits
  at s1 from t + 2.

NLP training
~~~~~~~~~~~~

The NLP wants a taken entry for a taken block, else a fall-through entry
when the FTB entry has one or two branch slots, no jump and a
``fall_through`` of 1 to 16. At the block's index:

=============================================== ================================================
Case                                            Action
=============================================== ================================================
nothing wanted, or a far target                 invalidate a tag match, ask the uBTB
every field matches                             set ``useful``
tag match, invalid or ``useful`` clear          write the wanted entry, ``useful`` set
another block's useful entry                    clear ``useful``, ask the uBTB
=============================================== ================================================

Only a taken block missing the uBTB asks it.

Repeated misses
~~~~~~~~~~~~~~~

Each FTB bank numbers its writes with an 8-bit count (``FTB_SEQ_W``) and
records the last 16 (``FTB_RECENT``), with set, tag and way, at the
number's low bits. When s0 reads a bank, the count less the buffer fill
goes to ``meta.ftb_stamp``. A buffered write takes the next number and
clears older records of its block or its set and way, and records itself
unless ``valid`` is 0. A packet without ``old_hit`` writes the way of a
record with its set and tag, else the pseudo-LRU victim when at most 16
writes are numbered from ``ftb_stamp`` on, else drops its FTB write.

Write buffers
~~~~~~~~~~~~~

Each FTB bank has a 4-entry ``lvf_fifo`` that writes its oldest entry when
s0 does not read the bank. While either is full, s1 does not enqueue.

TAGE-SC
-------

``lvf_tage_sc`` holds ``lvf_tage`` (tagged tables, ``use_alt``, LFSR) and
``lvf_sc`` (corrector tables, threshold) over the bimodal base. A
counter "steps toward o" by +1 for taken, else -1, saturating.
``path`` and ``t0`` to ``t3`` come from the snapshot.

Unit ports
~~~~~~~~~~

=== ===========================================================================
Dir Ports
=== ===========================================================================
in  ``init_valid``, ``init_row``, ``cfg_tage``, ``cfg_sc``, ``s0_valid``,
    ``s0_pc``, ``s0_hist`` (``hist_state_t``), ``s1_advance``,
    ``s1_base_taken``, ``train_valid``, ``train_pc``, ``train_hist``,
    ``train_br_valid``, ``train_br_taken``, ``train_tage_meta``,
    ``train_sc_meta``
out ``s3_taken``, ``s3_tage_meta``, ``s3_sc_meta``
=== ===========================================================================

A block looked up in cycle c stays in s1 until cycle d with ``s1_advance``
and is at s3 in d + 2, unless a new ``s0_valid`` replaces it. The BPU drives
``s0_valid`` with ``s0_fire``, ``s1_base_taken`` with bit 1 of the bimodal
counters, ``s1_advance`` with the enqueue, and ``train_valid``
and ``train_hist`` with an applied packet and its snapshot.
``s0_hist.ghist_ptr`` is ignored. Lookup and training are forbidden during
``init_valid`` and ignored in reset.

Tagged tables
~~~~~~~~~~~~~

===== ================ ================================ ========================================
Table ``H``            ``P``                            ``G``
===== ================ ================================ ========================================
T0    ``{2'b0, t0}``   0                                ``G[i] = t0[7 - i]``, ``G[8] = 0``
T1    ``t1.index``     ``path[9:0]``                    ``t1.tag ^ {t1.alt_tag, 1'b0}``
T2    ``t2.index``     ``path[15:6]``                   ``t2.tag ^ {t2.alt_tag, 1'b0}``
T3    ``t3.index``     ``{path[4:0], path[15:11]}``     ``t3.tag ^ {t3.alt_tag, 1'b0}``
===== ================ ================================ ========================================

``index = pc[10:1] ^ pc[20:11] ^ H ^ P`` and
``tag = pc[9:1] ^ pc[29:21] ^ G``. A row holds per slot ``valid``, a 9-bit
``tag``, a signed 3-bit ``ctr`` (taken at 0 or more, weak at -1 and 0) and a
2-bit ``u``. A table is four banks (``index[9:8]``)
of 128 x 60 ``lvf_sram_1r1w`` with bit-masked writes. Word w holds rows 2w
and 2w + 1 of ``index[7:0]`` in bits 29:0 and 59:30, and a row holds slot 0
``{valid, tag, ctr}`` in bits 12:0, slot 1 in 25:13, and the u of slots 0
and 1 in 27:26 and 29:28.

Lookup
~~~~~~

For slot k, the provider is the longest-history table whose entry is valid
with a matching tag, and p its ``ctr``. ``alt_taken`` is the direction of
the next hitting table below, else the base direction. ``tage_taken`` is the
base direction without a hit, ``alt_taken`` when p is weak and ``use_alt``
(signed 4 bits, shared by both slots) is 0 or more,
and p >= 0 otherwise.

Statistical corrector
~~~~~~~~~~~~~~~~~~~~~

Four tables of 128 rows (``lvf_sram_1r1w``, flops) hold a signed 6-bit
counter per slot k and TAGE direction d at bit ``(2k + d) * 6``. With
``s = pc[7:1] ^ pc[14:8]`` they are indexed by SC0 ``s``, SC1
``s ^ {3'b0, t0[3:0]}``, SC2 ``s ^ t0[6:0] ^ {6'b0, t0[7]}`` and SC3
``s ^ t1.index[6:0] ^ {4'b0, t1.index[9:7]}``. With c_i the counter (k,
``tage_taken``) of table i, ``total`` is the sum of ``2 c_i + 1`` over the
four tables plus ``8 (2 p + 1)``.
The SC direction is ``total >= 0``, confident when a table hit and
``|total| >= theta`` (unsigned 8 bits).

``s3_taken[k]`` is the base direction without ``cfg_tage``, ``tage_taken``
with ``cfg_tage`` alone, and with both the SC direction when confident, else
``tage_taken``. ``use_alt``, ``theta``, ``cfg_tage`` and ``cfg_sc`` are read
in the block's s2 cycle.

TAGE-SC meta
~~~~~~~~~~~~

``s3_tage_meta`` (``TAGE_META_W``) holds slot 0 in bits 15:0 and slot 1 in
31:16, each with ``useful`` (15:8, u of table j at ``2j + 9:2j + 8``),
``hit`` (7), ``provider`` (6:5) and ``ctr`` (4:2, both 0 without a hit),
``alt_taken`` (1) and ``tage_taken`` (0). ``s3_sc_meta`` (``SC_META_W``)
holds slot 0 in bits 23:0 and slot 1 in 47:24, c_i at ``6i + 5:6i``.

TAGE-SC training
~~~~~~~~~~~~~~~~

Each slot with ``train_br_valid[k]`` trains with o = ``train_br_taken[k]``,
its meta and the rows and tags of ``train_pc`` and ``train_hist``, from
state read at the cycle's start. u of table j comes from a matching
recent entry whose slot is known, else the meta.

#. With ``hit``, (``provider``, k) gets ``valid``, the tag and the meta
   ``ctr`` stepped toward o.
#. With ``hit`` and the provider direction unequal to ``alt_taken``, its u
   steps toward 3 when that direction is o, else toward 0, written even when
   saturated. With a weak ``ctr`` too, ``use_alt`` steps up when
   ``alt_taken`` is o, else down, slot 1 after slot 0.
#. When ``tage_taken`` is not o and the provider, if any, is not T3, the
   tables above it with u 0 are free. With none free, each gets u - 1.
   Otherwise the lowest free table, or the second lowest if any when LFSR
   bit k is 1, gets ``valid``, the tag, ``ctr`` 0 (taken) or -1, and u 0.

The 16-bit LFSR steps as
``lfsr = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 0)`` in a cycle with a trained
slot.

For a slot with ``hit`` the SC sum comes from the meta. When its
direction is not o or ``|total| < theta``, each c_i steps toward o, and the
signed 7-bit ``tc`` gains +1 if the direction was wrong, else -1.
With r = ``tc`` plus both slots' steps, r >= 32 steps ``theta`` up (to 255)
and r <= -32 down (to 0), zeroing ``tc``, else ``tc = r``.

Recent useful writes
~~~~~~~~~~~~~~~~~~~~

Each tagged table lists the last 8 rows with trained u (valid, row, and per
slot a known bit and u), replaced at a 3-bit pointer. When a packet writes a u
of the table and aging did not run at the cycle's start, a matching entry
takes the written slots' u and known bits at the cycle's end, else the
pointer's entry takes the row with only those and the pointer steps. Reset,
``init_valid`` and a packet that wraps the reset count clear the lists,
winning over a write.

Useful reset
~~~~~~~~~~~~

When a 14-bit count of packets with a trained slot wraps, it toggles the phase
and starts aging next cycle, which clears u bit 1 at phase 1, else bit 0.
Aging visits words 0 to 127 with a done flag per bank (16). A bank with its
flag clear and no training or array walk write in the cycle clears the phase
bit of its four u and sets its flag. When all flags are set at a cycle's end,
they clear and aging moves on. A wrap during aging restarts it at word 0.

Writes and their timing
~~~~~~~~~~~~~~~~~~~~~~~

A packet writes each table at most once, reaching the tagged RAMs next
cycle and the SC RAMs a cycle later. The SC registers its s0 index and reads
its rows in the block's first s1 cycle, so both kinds of lookup in cycle c
see packets of c - 2 and aging of c - 1 or earlier, and
``use_alt`` and ``theta`` in s2 cycle e packets of e - 1 or earlier. ``tc``,
the LFSR, the count and phase change at the end of the packet's cycle. Reset
zeroes ``use_alt``, ``tc``, the count and phase, sets ``theta`` to 24 and the
LFSR to ``16'h0001``, empties the write registers and stops aging. Each cycle
with ``init_valid`` and ``init_row`` below 128 zeroes that word of every
tagged bank and row of every SC table.

Local history
-------------

``lvf_local`` (``u_local``) predicts a branch from its own outcomes, for s3.
Its state changes at the end of a cycle.

History table
~~~~~~~~~~~~~

================================================================ =====================
Field                                                            Bits
================================================================ =====================
``valid``, ``tag``, ``choice`` (signed), ``useful``              1, 14, 4, 1
``buf`` (outcomes, 1 for taken), ``spec_ptr``, ``commit_ptr``    64, 6, 6
================================================================ =====================

The 32 entries are fully associative flops. A branch at ``a`` matches the
valid entry of ``ltag(a) = a[14:1] ^ a[28:15]``, at most one. An append writes
``buf[spec_ptr]`` and increments ``spec_ptr``, two in order. The history at
pointer p is ``w[i] = buf[(p - 1 - i) mod 64]``, i = 0 to 15.

Speculative update
~~~~~~~~~~~~~~~~~~

A block appends ``taken[k]`` for each valid branch slot k of its FTB entry
(zero on a miss), slot 1 only when ``taken[0]`` is 0 (``taken`` as in
`Predictions`_), each to the entry matching ``start_pc + 2 * offset``. Each
cycle the first of these applies:

=========================== ==============================================================
Event                       Update
=========================== ==============================================================
``ftq.restart``             Each ``spec_ptr`` takes the snapshot's, and the restart's bits
                            are kept.
the next cycle              The kept bits are appended.
s3 override                 The s3 block's appends are undone and redone with its final
                            directions, to its s2 entries. The s2 block appends nothing.
``s2_valid``                The s2 block appends its bimodal directions, matching in this
                            cycle.
=========================== ==============================================================

The restart's bits are those of `Restore`_, at
``pred.start_pc + 2 * slot_offset`` and ``restart.cfi_pc``, each to the
entry matching in the restart cycle, else dropped, as by a second restart.

Blocks, restarts and overrides append only while ``cfg.local_hist`` is set.
A block, restart bit or redone s3 append of a cycle with it clear appends
nothing, and restores and packets still move the pointers.

Snapshot and stall
~~~~~~~~~~~~~~~~~~

``local_ptr`` is each ``spec_ptr`` plus the cycle's appends to it, and a
packet sets every ``commit_ptr`` to its ``local_ptr``. With
``cfg.local_hist`` set, s1 does not enqueue while any
``(spec_ptr - commit_ptr) mod 64`` is 45 or more. With it clear, the local
history never holds s1, and no entry gains outcomes in flight. The
``local_ptr`` of a cycle with a restart or an s3 override is unspecified.
Restores move pointers only.

Lookup
~~~~~~

For slot k of the s2 block, a valid branch matching entry e, with w
at ``spec_ptr`` and ``rev`` the bit reversal:

* ``index0 = w[9:0] ^ {4'b0, w[15:10]} ^ {e, e}``,
* ``index1 = rev(w[15:6]) ^ {w[5:0], 4'b0} ^ {rev(e), e}``.

Both slots read the history before the block. Each entry keeps w in
``recent_q``, stale only in the cycle after a restart, which has no block in
s2 or s3. With ``c0 = LT0[index0]`` and
``c1 = LT1[index1]`` (1,024 signed 3-bit counters each, flops), the local
direction is ``sum = (2 c0 + 1) + (2 c1 + 1) >= 0``, confident when ``sum``
is nonzero. It replaces the s3 direction when confident, ``choice`` is 0 or
more and ``cfg_local`` (``cfg.tage`` and ``cfg.local_hist``) is set in the
s2 cycle. The s3 prediction, shift and override follow.

Local meta
~~~~~~~~~~

``local_meta`` (``s3_meta``) holds slot 0 in bits 33:0 and slot 1 in 67:34,
each with ``branch`` (33, a valid branch), ``offset`` (32:29, else 0), ``hit``
(28, bits 27:1 zero without), ``entry`` (27:23), ``index0`` (22:13),
``index1`` (12:3), ``local_taken`` (2), ``confident`` (1) and ``tsc_taken``
(0, the TAGE-SC direction, always).

Local training
~~~~~~~~~~~~~~

Slot k of a packet names the looked-up branch when the meta's ``branch`` is
set and its ``offset`` equals ``train_offset[k]``, the FTB slot's. For each
slot with ``br_valid[k]``, that match and ``hit``, o = ``br_taken[k]``:

#. When the sum from ``LT0[index0]`` and ``LT1[index1]`` is wrong or
   ``|sum| < 4``, both step toward o (slot 1 after slot 0 on one row).
#. With ``confident`` and ``local_taken`` unequal to ``tsc_taken``,
   ``choice`` steps up when ``local_taken`` is o, else down, slot 1 after
   slot 0.
#. With ``confident`` and ``local_taken`` equal to o, ``useful`` is set.

Then each slot with ``br_valid[k]``, slot 0 first, tries at its FTB slot
address to allocate when no entry matches, the slot did not name the looked-up
branch or ``tsc_taken`` is not o, and slot 0 did not try that ``ltag``. A
try examines the entry at a 5-bit victim count, which increments, takes
it (``valid``, the tag, ``choice`` 0, ``useful`` 0) when ``useful`` is
clear, else clears ``useful``. An allocation overrides a ``choice`` step or
``useful`` set of its entry, which overrides an examine clear, and keeps
``buf`` and the pointers. Counter writes land at the next cycle's end,
the next packet reads through them, and a lookup in cycle c sees packets of
c - 2. Reset clears the entries, counters and victim count.

Local ports
~~~~~~~~~~~

=== ===========================================================================
Dir Ports
=== ===========================================================================
in  ``cfg_local``, ``cfg_hist`` (``cfg.local_hist``), ``s2_block``
    (``s2_valid_q``), ``s2_pc``, ``s2_ftb_hit``, ``s2_entry``
    (``ftb_entry_t``), ``s2_dir`` (bimodal), ``s3_tsc_taken``,
    ``s3_override``, ``restart_*`` (``ftq.restart`` fields), ``train_valid``,
    ``train_pc``, ``train_offset``, ``train_br_valid``, ``train_br_taken``,
    ``train_ptr`` (``local_ptr``), ``train_meta``
out ``s1_ptr`` (``local_ptr``), ``full``, ``s3_taken``, ``s3_meta``
=== ===========================================================================

``s3_taken`` and ``s3_meta`` belong to the previous cycle's s2 block.

Return stack
------------

``lvf_ras`` keeps a committed ring of 32 addresses, changed by training,
and a speculative linked list of 32 slots. An action (``ras_action_t``)
holds push and pop flags and an address.

=== ===========================================================================
Dir Ports
=== ===========================================================================
in  ``s1_valid``, ``s2_valid``, ``s2_action``, ``s3_override``, ``s3_action``,
    ``restart_valid``, ``restart_state``, ``restart_action``, ``commit_valid``,
    ``commit_tosw``, ``commit_action``
out ``s1_state``, ``full``, ``s2_top``, ``s3_top``
=== ===========================================================================

Calls and returns
~~~~~~~~~~~~~~~~~

With ``x1`` and ``x5`` as link registers, a ``jal`` or ``jalr`` with a link
``rd`` pushes, and a ``jalr`` with a link ``rs1`` pops, unless ``rs1``
equals a link ``rd`` (a push only). Compressed jumps act as their expansion,
and fused ``auipc``/``jalr`` pairs as their ``jalr``. ``is_call`` marks a
push and ``is_ret`` a pop. The pushed address follows the jump or pair.

State
~~~~~

=================== ======== ============================================================
State               Bits     Meaning
=================== ======== ============================================================
slots               32 x 57  Address, ``nos`` (6) and ``nos_valid``.
``tosw``            6        Next slot to write, bit 5 counting passes.
``tosr``,           6, 1     Slot of the top if a speculative push.
``tosr_valid``
``bos``             6
``ssp``             5        Depth mod 32. A top outside live slots is committed ``ssp``.
``top``             50
committed           32 x 50  Ring, top at ``commit_ptr`` (5), ``commit_count`` (6) valid.
=================== ======== ============================================================

Slot x is live when ``(x - bos) mod 64 < (tosw - bos) mod 64``. ``tosr`` and
``nos`` count only while valid and live.

Push and pop
~~~~~~~~~~~~

A block's action comes from a taken slot 1 with ``is_call`` or ``is_ret``.
A push of ``a`` writes slot ``tosw`` with ``a``, ``nos = tosr`` and
``nos_valid`` = ``tosr`` live, then sets ``tosr = tosw`` (valid) and
``top = a`` and increments ``tosw`` and ``ssp``. A pop moves a live ``tosr`` to
its ``nos`` and ``nos_valid`` (else clears ``tosr_valid``), decrements
``ssp`` and sets ``top`` to the new ``tosr`` slot when live, else to
committed entry ``ssp - 1``. A pop then push does both, ``ssp`` unchanged.

s2 applies ``s2_action`` unless s3 overrides, and its return predicts
``s2_top``, the top before it. ``s1_state`` is the state after it. On an
override s3 applies its action to the state before its block, and its return
predicts ``s3_top``, that state's top. A restart loads ``restart_state`` (the
snapshot), and ``restart_action``, with ``cfi_valid`` and ``cfi_taken``, pops
on ``cfi_is_ret`` and then pushes ``cfi_pc + (cfi_is_rvc ? 2 : 4)`` on
``cfi_is_call``. ``bos`` and the committed ring are not restored. While
``tosw - bos`` is 32 after the s2 action, ``full`` is high and s1 does not
enqueue.

Committed stack
~~~~~~~~~~~~~~~

An applied packet with ``cfi_valid`` and ``cfi_taken`` pops on
``cfi_is_ret`` (``commit_ptr - 1``, ``commit_count - 1`` down to 0) and then
pushes on ``cfi_is_call`` (``commit_ptr + 1``, the address
``start_pc + 2 * cfi_offset + (cfi_is_rvc ? 2 : 4)`` at it,
``commit_count + 1`` up to 32). Every packet sets ``bos`` to
``commit_tosw``, its snapshot's ``ras_tosw`` and wrap bit. Reset clears the
pointers, ``tosr_valid``, ``top``, ``commit_count`` and committed ring, not
the slots.

ITTAGE
------

Each of the three ``lvf_ittage`` tables is a 256 x 61 ``lvf_sram_1r1w``
(valid, tag, 2-bit counter, target bits 49:1) with useful bits in flops.

===== ========================================================== ==================================
Table Index, 8 bits                                              Tag, 9 bits
===== ========================================================== ==================================
1     ``a``                                                      ``b``
2     ``a ^ {t0[3:0], t0[3:0]}``                                 ``b ^ {1'b0, t0[3:0], t0[3:0]}``
3     ``a ^ t1.index[7:0] ^ {6'b0, t1.index[9:8]} ^ path[7:0]``  ``b ^ t1.tag ^ {t1.alt_tag, 1'b0}``
===== ========================================================== ==================================

``a = pc[8:1] ^ pc[16:9]`` and ``b = pc[17:9] ^ pc[26:18]``. s1 reads, s2
compares tags, and the highest hit is the provider (``s3_provider``). With
``cfg.ittage`` and a provider, whatever its counter, an s3 prediction ending
taken at a slot 1 ``jalr`` without ``is_ret`` takes its target, overriding
when it differs. ``ittage_meta`` (``ITTAGE_META_W``) holds
from bit 0 ``provider`` (2, 0 for none), ``ctr`` (2), ``target`` (49) and
``used`` (1, s3 took the target).

ITTAGE training
~~~~~~~~~~~~~~~

A packet with ``cfi_valid``, ``cfi_taken``, kind ``jalr`` and no
``cfi_is_ret`` trains with the snapshot and actual target ``cfi_target``:

======================================= ===================================================
Case                                    Action
======================================= ===================================================
provider right                          counter + 1 (to 3), useful set unless the FTB was
                                        right (``old_hit``, slot 1 valid at ``cfi_offset``,
                                        target ``cfi_target``)
provider wrong                          counter - 1 if above 0, else the actual target,
                                        and useful clear
``mispredict``, no provider or below 3  allocate in the lowest higher table with useful
                                        clear (tag, counter 0, target, useful clear), else
                                        clear those useful bits
======================================= ===================================================

Initialization
--------------

After reset a 256-cycle walk invalidates the FTB and ITTAGE, sets the
bimodal counters to 2 and clears the FTB replacement state and TAGE-SC
tables, and ``init_done`` rises after its last row. Reset clears the NLP and
uBTB valid bits, NLP useful bits, uBTB replacement state and pending write,
history buffer and ITTAGE useful bits. ``start`` marks every array
walk done, and a pulse is kept. In the first cycle with both seen,
s0 takes ``boot_pc``, registered in reset, with zero history.

Configuration
-------------

``cfg`` holds the ``CTRL`` enables (the interface specification, Registers),
with ``cfg.local_hist`` for ``LOCAL``. They gate predictions only, and
disabled tables keep working, except that a clear ``cfg.local_hist`` also
stops the local history appends (`Snapshot and stall`_). With ``cfg.tage`` clear s3 never overrides for
a direction.

Timing
------

Each FTB way has its own read address mux (``sram_addr``, ``dont_touch``,
from ``rd_index`` and ``bank_read`` under ``keep``), and each TAGE bank XORs
``s0_pc_term`` and ``s0_hist_row`` (``keep``) into its own ``raddr``
(``dont_touch``).

The core keeps the s2 and s3 overrides short. s2 compares each outcome of
the two bimodal directions with the s1 prediction, and s3 each outcome of
the TAGE-SC and local directions with the s2 prediction, in parallel from
registers, and the directions pick one result. s3's four predictions and
return stack actions are built from the entry in the s2 cycle. Target
regions are classified by bit compares rather than a subtract, which keeps
the training writes short. An FTB write buffer takes no push while full, which the training
hold already ensures, so that the s0 read does not reach the buffer's write
enables.

Observation for verification
----------------------------

``lvf_bpu_checker``, ``lvf_ras_checker`` (``lvf_bpu_bind``),
``lvf_tage_sc_checker`` (``rtl/chk/tage_chk.f``), ``lvf_ittage_checker`` and
``lvf_local_checker`` assert these rules and invariants (one FTB way per
block, unique uBTB and local tags). The names below, under ``u_bpu``
in ``lvf_top`` (``u_core`` holding ``u_ras`` and ``u_local``), are registers or decoded from them, hold while ``rst_n`` is
low, and share the prefix of their row's first name.

=================================================== ==========================================
Name                                                Meaning
=================================================== ==========================================
``u_tage_sc.train_valid``, ``train_pc``,            One cycle per applied packet, no path
``train_br_valid``, ``train_br_taken``              from a BPU input.
``u_ras.commit_stack_q``, ``commit_ptr_q``,         Entry k from the top at
``commit_count_q``                                  ``(commit_ptr_q - k) mod 32``, k below
                                                    ``commit_count_q``.
``u_ras.commit_push``, ``commit_push_addr``,        One cycle per committed taken call or
``commit_pop``                                      return, in commit order, seen in the
                                                    registers a cycle later.
``u_ras.full``, ``u_local.full``
``u_local.u_hist.valid_q``, ``useful_q``,           Entry e at index e.
``tag_q``, ``buf_q``, ``spec_q``, ``commit_q``
=================================================== ==========================================

Limitations
-----------

* The local history tracks 32 branches that TAGE-SC mispredicted, from their
  first commit, and branches of one ``ltag`` share an entry.
* While ``CTRL.LOCAL`` is clear, the histories keep the outcomes they held
  when it was cleared, and the local tables still train from them. After
  ``CTRL.LOCAL`` is set again, each entry predicts from those old outcomes
  until its branch has run 16 more times.
* Every FTQ snapshot holds the 32 entries' ``local_ptr`` fields (192 bits),
  which costs 12,288 flops over the 64 entries.
* The return stack keeps no count of repeated pushes of one address
  (``ras_sctr`` is 0), so in a call chain deeper than 32 the returns past the
  32 most recent calls are mispredicted.
* An indirect call that is not predicted and whose target equals the block's
  predicted next PC is pushed only when the back end redirects on it, so a
  return fetched before that redirect is mispredicted.
* TAGE-SC trains from the counters read at prediction, so when a second
  packet for an entry was looked up before the first one was written, it
  overwrites the first one's step. Training takes the useful counters of the
  last 8 rows it wrote per table (`Recent useful writes`_) ahead of the meta,
  and a stale counter of an older row can undo an aging clear.
* An FTB fill is dropped when more than 16 writes of its bank happen between
  the block's lookup and its training (`Repeated misses`_), so cold code
  under a stalled back end can take more than one pass to reach the FTB. An
  update can still overwrite another one in flight for the same entry (see
  the commit unit's document, Limitations). Both cost prediction accuracy,
  never correctness.

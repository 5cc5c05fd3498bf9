Branch prediction unit
======================

The branch prediction unit (``lvf_bpu``) writes one fetch block per cycle
into the FTQ through a four-stage overriding pipeline. s1 predicts from the
next-line predictor (NLP) and micro-BTB (uBTB), s2 from the fetch target
buffer (FTB), bimodal table and return stack, and s3 from TAGE-SC, the local
predictor and ITTAGE.

Ports
-----

=================== ============================ =========================================
Port                Dir                          Meaning
=================== ============================ =========================================
``clk``, ``rst_n``  in                           Clock, synchronous active-low reset.
``boot_pc``         in                           First block start, registered in reset.
``start``           in                           All array walks done (a pulse is kept).
``init_done``       out                          The BPU's walk is done.
``cfg``             in                           See `Configuration`_.
``ftq``             ``lvf_bpu_ftq_if.bpu``       Enqueue, s2 and s3 results, kill, restart.
``update``          ``lvf_bpu_update_if.bpu``    Training packets.
=================== ============================ =========================================

Pipeline
--------

s0, the input side of the s1 registers, drives the FTB and TAGE read
addresses from the first valid of ``ftq.restart`` (the cycle after a
redirect), an s3 override, an s2 override, the enqueuing s1 prediction and
``boot_pc``. ``ftq.kill`` keeps blocks out of s1 and clears s1 to s3 at the
cycle's end, without gating ``s2_valid`` and ``s3_valid``.

s1 raises ``enq_valid`` while it holds a block, which moves to s2 on
``enq_ready`` with ``enq_ptr`` as its ``s2_ptr`` and ``s3_ptr``. s2 and s3
never stall. ``enq_valid`` is low with ``kill``, an override and the stalls
of `Write buffers`_, `Full speculative stack`_ and `Snapshot and stall`_. A
waiting block keeps its start and snapshot, but its prediction follows
training writes to its NLP or uBTB entry.

Overrides
~~~~~~~~~

s2 overrides (``s2_override``) when its ``taken``, ``next_pc``,
``taken_offset`` (if taken) or shifted history bits differ from s1's,
dropping the s1 block and restarting s0 at its ``next_pc`` with the history
after it. s3 does the same against s2 (``s3_override``, ``s2_valid`` low).

Predictions
-----------

Each stage writes a whole ``block_pred_t``. A not-taken block has
``next_pc = start_pc + 2 * fall_through``.

========================= ===================================== ================ ====================
Source                    Prediction                            ``fall_through`` History bits
========================= ===================================== ================ ====================
s1 uBTB hit               entry and its counters                entry            predicted slots
s1 NLP taken entry        taken at the stored offset and target 16               ``br_before`` 0s, then 1 with ``taken_is_br``
s1 NLP fall-through entry not taken                             stored           0, or 00 with ``taken_is_br``
s1 miss, s2 FTB miss      not taken                             16               none
s2 FTB hit                entry and bimodal counters            entry            predicted slots
s3 FTB hit                entry, final directions and targets   entry            predicted slots
s3 FTB miss               s2's                                  s2's             s2's
========================= ===================================== ================ ====================

s1 uses an enabled uBTB hit, else an enabled NLP hit. ``ftb_hit`` and the
slots come from a uBTB or FTB hit, else 0. The first taken slot ends the
block, a slot being taken when valid and a jump, or a branch with
``always_taken`` or a counter of 2 or more. A taken slot 1 with ``is_ret``
takes the return stack's top at s2 and s3, and a ``jalr`` without ``is_ret``
may take the ITTAGE target at s3. ``s2_ftb_entry`` and ``s3_ftb_entry`` are
the decoded entry with invalid slots zeroed, or zero. A stored
``fall_through`` of 0 decodes as 16.

``s3_meta`` holds ``nlp_hit`` (with ``cfg.nlp``), ``ubtb_hit`` (s1 used the
uBTB), ``ftb_hit``, ``ftb_way``, ``ftb_stamp``, ``bim_ctr`` (both counters),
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
FTB are flops, and the uBTB and each FTB set use pseudo-LRU. Each FTB bank
and way is a 256 x 102 ``lvf_sram_1rw``. s0 reads one bank, and s1 registers
its lowest matching way.

A target is kept as low bits and a region giving its upper bits from the
block start's: 0 same, 1 plus one, 2 minus one, 3 far (the start's in the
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

A uBTB entry has these fields with a 20-bit tag and two 2-bit counters.

NLP entry
~~~~~~~~~

======================= ====== ========================== ===========================
Field                   Bits   Taken entry                Fall-through (region 3)
======================= ====== ========================== ===========================
``valid``, ``useful``   1, 1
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

A bit is written to the 512-bit global buffer at ``ghist_ptr`` (9 bits),
which then increments. A taken block sets the 16-bit
``path_hist = (path_hist << 1) ^ start_pc[16:1] ^ taken_offset``.

A block shifts in a bit per branch slot up to the taken one (1 if taken), at
most two, and none for jumps, from the source that `Predictions`_ gives.

Length L folds into W bits as ``fold[i mod W] ^= h[i]`` for i below L,
``h[0]`` the youngest. A shift flips bit ``(L - 1) mod W`` with the leaving
bit, rotates left by one and XORs the new bit into bit 0. ``folded_hist``
(89 bits) holds ``t0``, the 8 newest bits (``t0[i] = h[i]``), and ``t1`` to
``t3`` for lengths 21, 55 and 144, with folds ``index`` (10), ``tag`` (9)
and ``alt_tag`` (8).

Snapshot
~~~~~~~~

``enq_snapshot`` is the state before the block: ``ghist_ptr``,
``path_hist``, ``folded_hist``, ``hist_oldest`` (8 bits, per length L
``ghist[ptr - L]`` and ``ghist[ptr - L + 1]`` in bits 0 and 1), the return
stack's ``ras_ssp`` (5), ``ras_tosr`` and ``ras_tosw`` (bits 4:0),
``ras_tosr_wrap`` and ``ras_tosw_wrap`` (bit 5), ``ras_tosr_valid``,
``ras_top`` (50), ``ras_sctr`` (5, zero) and ``local_ptr`` (192, entry e's
``spec_ptr`` in bits ``6e + 5:6e``).

Restore
~~~~~~~

A restart rebuilds its block's bits for s0 of the same cycle: a 0 for each
slot of ``restart.pred`` with ``slot_valid`` and ``slot_offset`` below
``restart.cfi_offset`` (jumps included, whatever ``cfi_valid``), then
``cfi_taken`` when ``cfi_valid`` is set and ``cfi_kind`` is a branch, at
most two bits. ``path_hist`` takes the block at ``cfi_offset`` with
``cfi_valid`` and ``cfi_taken``. Restores read ``hist_oldest``, because the
buffer is written a cycle after its block leaves s0.

Training
--------

A packet accepted on ``update.valid`` and ``update.ready`` is held one cycle
and applied to every table as it leaves. ``update.ready`` is low before
``init_done`` and while the held packet writes an FTB bank whose buffer is
full. The block's FTB entry is ``new_entry`` with ``ftb_write``, else
``old_entry`` with ``old_hit``. The block ended taken with ``cfi_valid`` and
``cfi_taken``.

* FTB: ``ftb_write`` writes ``new_entry`` at ``start_pc``, in way
  ``meta.ftb_way`` with ``old_hit``, else by `Repeated misses`_, and
  touches it after an s2 hit's touch.
* Bimodal: each ``br_valid`` counter steps toward ``br_taken`` (0 to 3),
  and back-to-back packets both count.
* uBTB: a tag hit steps its ``br_valid`` counters likewise and takes the
  block's FTB entry if any. Else, when the NLP asks (or ``cfg.nlp`` is off
  and the block ended taken) and the FTB entry's slot 1 region is not far,
  the pseudo-LRU victim takes it with counters of 2, or 1 for a not-taken
  branch. The hit or fill is touched after the s1 touch and written next
  cycle from a write register that reset clears, so a fill of cycle t hits
  at s1 from t + 2. The next packet sees the pending write.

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

Only a taken block that misses the uBTB asks it.

Repeated misses
~~~~~~~~~~~~~~~

Each FTB bank numbers its writes with an 8-bit count (``FTB_SEQ_W``) and
records the last 16 (``FTB_RECENT``) with set, tag and way, at the slot of
the number's low bits. When s0 reads a bank, the count less the buffer fill
goes to ``meta.ftb_stamp``. A buffered write takes the next number and
clears older records of its block or its set and way, and one with ``valid``
0 records nothing else. A packet without ``old_hit`` writes the way of a
record with its set and tag, else the pseudo-LRU victim when at most 16
writes are numbered from ``ftb_stamp`` on, else drops its FTB write.

Write buffers
~~~~~~~~~~~~~

Each FTB bank has a 4-entry ``lvf_fifo`` that writes its oldest entry when
s0 does not read the bank. While either is full, s1 does not enqueue for one
cycle.

TAGE-SC
-------

``lvf_tage_sc`` holds ``lvf_tage`` (tagged tables, ``use_alt``, the LFSR)
and ``lvf_sc`` (corrector tables, threshold) over the bimodal base. A
counter "steps toward o" by +1 for taken and -1 otherwise, saturating.
Signed values are two's complement, ``pc`` is the block start, and ``path``
and ``t0`` to ``t3`` come from the snapshot.

Unit ports
~~~~~~~~~~

======================================= ===== ======================= ==========================================
Port                                    Dir   Width                   Meaning
======================================= ===== ======================= ==========================================
``init_valid``, ``init_row``            in    1, 8                    Array walk.
``cfg_tage``, ``cfg_sc``                in    1, 1                    Read in the block's s2 cycle.
``s0_valid``, ``s0_pc``, ``s0_hist``    in    1, 50, ``hist_state_t`` Lookup (``ghist_ptr`` ignored).
``s1_advance``, ``s1_base_taken``       in    1, 2                    s1 block to s2, its bimodal bits 1.
``s3_taken``                            out   2                       Final directions.
``s3_tage_meta``, ``s3_sc_meta``        out   32, 48
``train_valid``, ``train_pc``,          in    1, 50,                  Training packet and its snapshot.
``train_hist``                                ``hist_state_t``
``train_br_valid``, ``train_br_taken``  in    2, 2
``train_tage_meta``, ``train_sc_meta``  in    32, 48
======================================= ===== ======================= ==========================================

The ports are flat, on ``clk`` and ``rst_n``. A block looked up in cycle c
stays in s1 until the cycle d with ``s1_advance`` and is at s3 in d + 2. A
new ``s0_valid`` replaces the s1 block. The BPU drives ``s0_valid`` with
``s0_fire``, ``s1_advance`` with the enqueue and ``train_valid`` when a
packet is applied. Lookup and training are forbidden during ``init_valid``
and ignored in reset.

Tagged tables
~~~~~~~~~~~~~

===== ====== ================ ================================ ========================================
Table Length ``H``            ``P``                            ``G``
===== ====== ================ ================================ ========================================
T0    8      ``{2'b0, t0}``   0                                ``G[i] = t0[7 - i]``, ``G[8] = 0``
T1    21     ``t1.index``     ``path[9:0]``                    ``t1.tag ^ {t1.alt_tag, 1'b0}``
T2    55     ``t2.index``     ``path[15:6]``                   ``t2.tag ^ {t2.alt_tag, 1'b0}``
T3    144    ``t3.index``     ``{path[4:0], path[15:11]}``     ``t3.tag ^ {t3.alt_tag, 1'b0}``
===== ====== ================ ================================ ========================================

``index = pc[10:1] ^ pc[20:11] ^ H ^ P`` and
``tag = pc[9:1] ^ pc[29:21] ^ G``. A row holds one entry per slot under one
tag: ``valid``, a 9-bit ``tag``, a signed 3-bit ``ctr`` (taken at 0 or more,
weak at -1 and 0) and a 2-bit ``u``. A table is four banks (``index[9:8]``)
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
(signed 4 bits, shared by both slots, read in the s2 cycle) is 0 or more,
and p >= 0 otherwise.

Statistical corrector
~~~~~~~~~~~~~~~~~~~~~

Four tables of 128 rows (``lvf_sram_1r1w``, flops) hold a signed 6-bit
counter per slot k and TAGE direction d at bit ``(2k + d) * 6``. With
``s = pc[7:1] ^ pc[14:8]`` they are indexed by SC0 ``s``, SC1
``s ^ {3'b0, t0[3:0]}``, SC2 ``s ^ t0[6:0] ^ {6'b0, t0[7]}`` and SC3
``s ^ t1.index[6:0] ^ {4'b0, t1.index[9:7]}``. With c_i the counter (k,
``tage_taken``) of table i,
``total = (2 c_0 + 1) + (2 c_1 + 1) + (2 c_2 + 1) + (2 c_3 + 1) + 8 (2 p + 1)``.
The SC direction is ``total >= 0``, confident when a table hit and
``|total| >= theta`` (unsigned 8 bits, read in the s2 cycle).

``s3_taken[k]`` is the base direction without ``cfg_tage``, ``tage_taken``
with ``cfg_tage`` alone, and with both the SC direction when confident, else
``tage_taken``.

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
its meta, and the rows and tags of ``train_pc`` and ``train_hist``, from
state read at the start of the cycle. u of table j comes from the recent
list (see `Recent useful writes`_), else the meta.

#. With ``hit``, (``provider``, k) gets ``valid``, the tag and the meta
   ``ctr`` stepped toward o.
#. With ``hit`` and the provider direction unequal to ``alt_taken``, its u
   steps toward 3 when that direction is o, else toward 0, and is written
   even when saturated. With a weak ``ctr`` too, ``use_alt`` steps up when
   ``alt_taken`` is o, else down, slot 1 after slot 0.
#. When ``tage_taken`` is not o and no table hit or the provider is not T3,
   the tables above it with u 0 are free. With none free, each gets u - 1.
   Otherwise the lowest free table, or the second lowest if any when LFSR
   bit k is 1, gets ``valid``, the tag, ``ctr`` 0 (taken) or -1, and u 0.

The 16-bit LFSR (reset ``16'h0001``) steps as
``lfsr = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 0)`` in every cycle with a
trained slot.

For a slot with ``hit``, the SC sum is formed from the meta. When its
direction is not o or ``|total| < theta``, each c_i steps toward o, and the
signed 7-bit ``tc`` gains +1 for a wrong direction and -1 for a right one.
With r = ``tc`` plus both slots' steps, r >= 32 steps ``theta`` up (to 255)
and r <= -32 down (to 0), zeroing ``tc``, else ``tc = r``.

Recent useful writes
~~~~~~~~~~~~~~~~~~~~

Each tagged table lists the last 8 rows whose u was trained (valid, row, and
per slot a known bit and u), replaced at a 3-bit pointer. A slot reads u
from a matching entry when known. At the end of a cycle whose packet writes
a u of the table, unless aging ran at its start, a matching entry takes the
written slots' u and known bits, else the pointer's entry takes the row with
only those and the pointer steps. Reset, ``init_valid`` and a packet that
wraps the reset count clear the lists, winning over a write.

Useful reset
~~~~~~~~~~~~

A 14-bit count of packets with a trained slot wraps from 16,383 to 0,
toggles the phase and starts aging in the next cycle, which clears u bit 1
at phase 1 and bit 0 at phase 0. Aging visits words 0 to 127 with a done
flag per bank (16). A bank with its flag clear and no training or array walk
write in the cycle clears the phase bit of its four u and sets its flag. At
the end of a cycle with all flags set, those set in it included, they clear
and the walk moves on, ending after word 127. A wrap during aging restarts
it at word 0.

Writes and their timing
~~~~~~~~~~~~~~~~~~~~~~~

A packet writes each table at most once, reaching the RAMs in the next
cycle. A lookup in cycle c sees packets of c - 2 and aging of c - 1 or
earlier, and ``use_alt`` and ``theta`` in s2 cycle e packets of e - 1 or
earlier. ``tc``, the LFSR, the count and phase change at the end of the
packet's cycle. Training never stalls. Reset zeroes ``use_alt``, ``tc``, the
count and phase, sets ``theta`` to 24 and the LFSR to ``16'h0001``, empties
the write registers and stops aging. Each cycle with ``init_valid`` and
``init_row`` below 128 zeroes word ``init_row`` of every tagged bank and row
``init_row`` of every SC table.

Local history
-------------

``lvf_local`` (``u_local``) predicts a branch from its own outcomes, for s3
to use over TAGE-SC. Its state is read at the start of a cycle and changes
at its end.

History table
~~~~~~~~~~~~~



=================== ===== ==========================================================
Field               Bits  Meaning
=================== ===== ==========================================================
``valid``, ``tag``  1, 14 ``ltag(a) = a[14:1] ^ a[28:15]`` for a branch at ``a``.
``choice``          4     Signed. The local direction is used at 0 or more.
``useful``          1     A confident, right local direction since last examined.
``buf``             64    Circular outcome buffer, 1 for taken.
``spec_ptr``        6     Outcomes appended, mod 64.
``commit_ptr``      6     ``spec_ptr`` before the last committed block.
=================== ===== ==========================================================

The 32 entries are fully associative flops. A branch matches the valid entry
of its ``ltag``, at most one. Appending writes ``buf[spec_ptr]`` and
increments ``spec_ptr``, two appends in order. The history at pointer p is
``w[i] = buf[(p - 1 - i) mod 64]``, i = 0 to 15.

Speculative update
~~~~~~~~~~~~~~~~~~

A block with FTB entry E (zero on a miss) appends ``taken[0]`` at slot 0
when it is a valid branch, then ``taken[1]`` at slot 1 when it is a valid
branch and ``taken[0]`` is 0 (``taken`` as in `Predictions`_), each to the
entry matching ``start_pc + 2 * offset``, if any. Each cycle the first of
these applies:

=========================== ==============================================================
Event                       Update
=========================== ==============================================================
``ftq.restart``             Each ``spec_ptr`` takes the snapshot's, and the restart's bits
                            are kept.
the next cycle              The kept bits are appended.
s3 override                 The s3 block's appends are undone and redone with its final
                            directions, to its s2 entries. The s2 block appends nothing.
``s2_valid``                The s2 block appends its bimodal directions to the entries
                            it matches in this cycle.
=========================== ==============================================================

The restart's bits are those of `Restore`_, at
``pred.start_pc + 2 * slot_offset`` and ``restart.cfi_pc``, each to the
entry matching in the restart cycle, else dropped. A second restart drops
them.

Snapshot and stall
~~~~~~~~~~~~~~~~~~

``local_ptr`` is each ``spec_ptr`` plus the bits appended to it in the same
cycle. A packet sets every ``commit_ptr`` to its ``local_ptr``. s1 does not
enqueue while any ``(spec_ptr - commit_ptr) mod 64`` is 45 or more, whatever
``cfg.local_hist`` holds, nor in a cycle with a restart or an s3 override,
when ``s1_ptr`` is not specified. Restores move pointers only.

Lookup
~~~~~~

For slot k of the s2 block, a valid branch matching entry e (5 bits), with w
at ``spec_ptr`` and ``rev`` the bit reversal:

* ``index0 = w[9:0] ^ {4'b0, w[15:10]} ^ {e, e}``,
* ``index1 = rev(w[15:6]) ^ {w[5:0], 4'b0} ^ {rev(e), e}``.

Both slots read the history before the block. With ``c0 = LT0[index0]`` and
``c1 = LT1[index1]`` (1,024 signed 3-bit counters each, flops), the local
direction is ``sum = (2 c0 + 1) + (2 c1 + 1) >= 0``, confident when ``sum``
is nonzero. It replaces the s3 direction when confident, ``choice`` is 0 or
more and ``cfg.tage`` and ``cfg.local_hist`` are set in the s2 cycle. The s3
prediction, shift and override follow the s3 directions.

Local meta
~~~~~~~~~~

``local_meta`` holds slot 0 in bits 33:0 and slot 1 in 67:34, each with
``branch`` (33, a valid branch), ``offset`` (32:29, else 0), ``hit`` (28,
bits 27:1 zero without), ``entry`` (27:23), ``index0`` (22:13), ``index1``
(12:3), ``local_taken`` (2), ``confident`` (1) and ``tsc_taken`` (0, the
TAGE-SC direction, for every slot).

Local training
~~~~~~~~~~~~~~

Slot k of a packet names the looked-up branch when the meta's ``branch`` is
set and its ``offset`` equals slot k's in the block's FTB entry. For each
slot with ``br_valid[k]``, that match and ``hit``, o = ``br_taken[k]``:

#. When the sum from ``LT0[index0]`` and ``LT1[index1]`` is wrong or
   ``|sum| < 4``, both step toward o (slot 1 after slot 0 on one row).
#. With ``confident`` and ``local_taken`` unequal to ``tsc_taken``,
   ``choice`` steps up when ``local_taken`` is o, else down, slot 1 after
   slot 0.
#. With ``confident`` and ``local_taken`` equal to o, ``useful`` is set.

Then slot 0 and slot 1 with ``br_valid[k]``, at their FTB slot address, try
to allocate when no entry matches, the slot did not name the looked-up
branch or ``tsc_taken`` is not o, and slot 0 did not try that ``ltag``. A
try examines the entry at a 5-bit victim count, which increments, and takes
it (``valid``, the tag, ``choice`` 0, ``useful`` 0) when ``useful`` is
clear, else clears ``useful``. An allocation overrides a ``choice`` step or
``useful`` set of its entry, which overrides an examine clear, and leaves
``buf`` and the pointers. Counter writes land at the end of the next cycle,
the next packet reads through them, and a lookup in cycle c sees packets of
c - 2. Reset clears all entries, counters and the victim count.

Local ports
~~~~~~~~~~~

================================================ ===== ================== =========================================
Port                                             Dir   Width              Meaning
================================================ ===== ================== =========================================
``cfg_local``                                    in    1                  ``cfg.tage`` and ``cfg.local_hist``.
``s2_block``, ``s2_pc``, ``s2_ftb_hit``,         in    1, 50, 1,          ``s2_valid_q``, the s2 start, FTB hit,
``s2_entry``, ``s2_dir``                               ``ftb_entry_t``, 2 entry and bimodal directions.
``s1_ptr``, ``full``                             out   192, 1             ``local_ptr`` and the stall.
``s3_tsc_taken``, ``s3_override``                in    2, 1
``s3_taken``, ``s3_meta``                        out   2, 68              For the previous cycle's s2 block.
``restart_*``                                    in                       ``valid``, ``local_ptr``, ``pred``
                                                                          fields and ``cfi_*`` of ``ftq.restart``.
``train_valid``, ``train_pc``, ``train_offset``  in    1, 50, 2 x 4       Packet, start, FTB slot offsets.
``train_br_valid``, ``train_br_taken``           in    2, 2
``train_ptr``, ``train_meta``                    in    192, 68            ``local_ptr``, ``local_meta``.
================================================ ===== ================== =========================================

Return stack
------------

``lvf_ras`` keeps a committed ring of 32 addresses, changed by training, and
a speculative linked list of 32 slots, changed at s2, s3 and restart. An
action (``ras_action_t``) holds push and pop flags and an address.

============================================================= ============= =======================================
Port                                                          Dir           Meaning
============================================================= ============= =======================================
``s1_valid``, ``s1_state``, ``full``                          in, out, out  s1 snapshot state, stall.
``s2_valid``, ``s2_action``, ``s2_top``                       in, in, out   s2 action, top before it.
``s3_override``, ``s3_action``, ``s3_top``                    in, in, out   s3 action, top before the block.
``restart_valid``, ``restart_state``, ``restart_action``      in            Snapshot, redirecting action.
``commit_valid``, ``commit_tosw``, ``commit_action``          in            Packet, snapshot ``tosw``, action.
============================================================= ============= =======================================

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
``tosr``,           6, 1     Slot of the top when it is a speculative push.
``tosr_valid``
``bos``             6        Snapshot ``ras_tosw`` of the last trained block.
``ssp``             5        Depth mod 32. A top outside live slots is committed ``ssp``.
``top``             50       Top address.
committed           32 x 50  Ring, top at ``commit_ptr`` (5), ``commit_count`` (6) valid.
=================== ======== ============================================================

Slot x is live when ``(x - bos) mod 64 < (tosw - bos) mod 64``. ``tosr`` and
``nos`` count only while valid and live.

Push and pop
~~~~~~~~~~~~

A block's action comes from a taken slot 1 with ``is_call`` or ``is_ret``. A
push of ``a`` writes slot ``tosw`` with ``a``, ``nos = tosr`` and
``nos_valid`` = ``tosr`` live, then sets ``tosr = tosw`` (valid), increments
``tosw`` and ``ssp`` and sets ``top = a``. A pop moves a live ``tosr`` to
its ``nos`` and ``nos_valid`` (else clears ``tosr_valid``), decrements
``ssp`` and sets ``top`` to the new ``tosr`` slot when live, else to
committed entry ``ssp - 1``. A pop then push does both, ``ssp`` unchanged.

s2 applies its action unless s3 overrides, and its return predicts the top
before it. s1's snapshot is the state after it. On an override, s3 applies
its action to the state before its block, and its return predicts that top.
A restart loads the snapshot and, with ``cfi_valid`` and ``cfi_taken``, pops
on ``cfi_is_ret`` and then pushes ``cfi_pc + (cfi_is_rvc ? 2 : 4)`` on
``cfi_is_call``. ``bos`` and the committed ring are not restored.

Full speculative stack
~~~~~~~~~~~~~~~~~~~~~~

s1 does not enqueue while ``tosw - bos`` is 32 after the s2 action, and
``full`` is high.

Committed stack
~~~~~~~~~~~~~~~

An applied packet with ``cfi_valid`` and ``cfi_taken`` pops on
``cfi_is_ret`` (``commit_ptr - 1``, ``commit_count - 1`` down to 0) and then
pushes on ``cfi_is_call`` (``commit_ptr + 1``, the address
``start_pc + 2 * cfi_offset + (cfi_is_rvc ? 2 : 4)`` at it,
``commit_count + 1`` up to 32). Every packet sets ``bos`` to its snapshot's
``ras_tosw`` and wrap bit. Reset clears the pointers, ``tosr_valid``,
``top``, ``commit_count`` and the committed ring, not the slots.

ITTAGE
------

``lvf_ittage`` predicts indirect jumps that are not returns, over the FTB
target. Each of three tables is a 256 x 61 ``lvf_sram_1r1w`` (valid, 9-bit
tag, 2-bit counter, target bits 49:1) with useful bits in flops.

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
taken at slot 1 of kind ``jalr`` without ``is_ret`` takes its target,
overriding when it differs. ``ittage_meta`` (``ITTAGE_META_W``, 54) holds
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
provider wrong, counter above 0         counter - 1, useful clear
provider wrong, counter 0               actual target, useful clear
``mispredict``, no provider or below 3  allocate in the lowest higher table with useful
                                        clear (tag, counter 0, target, useful clear), else
                                        clear those useful bits
======================================= ===================================================

Initialization
--------------

After reset a 256-cycle walk invalidates the FTB and ITTAGE, sets the
bimodal counters to 2, and clears the FTB replacement state and the TAGE-SC
tables. Reset clears the NLP and uBTB valid bits, NLP useful bits, uBTB
replacement state and pending write, the history buffer and the ITTAGE
useful bits. ``init_done`` rises after the last row. In the first cycle with
``init_done`` and ``start`` seen, s0 takes ``boot_pc`` with zero history.

Configuration
-------------

``cfg`` gates predictions only, and disabled tables keep working.
``cfg.nlp`` and ``cfg.ubtb`` act on the cycle's s1 lookup, ``cfg.tage``,
``cfg.sc`` and ``cfg.local_hist`` (``CTRL.LOCAL``, only with ``cfg.tage``)
on the s2 block, ``cfg.ras`` on the s2 and s3 return targets (else the FTB
target) and ``cfg.ittage`` on the s3 target. With ``cfg.tage`` clear s3
never overrides for a direction.

Timing
------

Each FTB way has its own read address mux (``sram_addr``, ``dont_touch``,
from ``rd_index`` and ``bank_read`` under ``keep``), and each TAGE bank XORs
``s0_pc_term`` and ``s0_hist_row`` (``keep``) into its own ``raddr``
(``dont_touch``).

Checks
------

``lvf_bpu_checker``, ``lvf_ras_checker`` (``lvf_bpu_bind``),
``lvf_tage_sc_checker`` (``rtl/chk/tage_chk.f``), ``lvf_ittage_checker`` and
``lvf_local_checker`` assert these rules and their invariants, such as one
FTB way per block and unique uBTB and local tags.

Observation for verification
----------------------------

These names under ``u_bpu`` in ``lvf_top`` are registers or decoded from
them, hold while ``rst_n`` is low, and share the prefix of their row's first
name.

=================================================== ================== ==========================================
Name                                                Width              Meaning
=================================================== ================== ==========================================
``u_tage_sc.train_valid``, ``train_pc``,            1, 50, 2, 2        One cycle per applied packet, no path
``train_br_valid``, ``train_br_taken``                                 from a BPU input.
``u_ras.commit_count_q``, ``commit_ptr_q``          6, 5
``u_ras.commit_stack_q``                            32 x 50            Entry k from the top at
                                                                       ``(commit_ptr_q - k) mod 32``, k
                                                                       below ``commit_count_q``.
``u_ras.commit_push``, ``commit_push_addr``,        1, 50, 1           A committed action this cycle.
``commit_pop``
``u_ras.full``, ``u_local.full``                    1, 1               The s1 stalls.
``u_local.u_hist.valid_q``, ``useful_q``, ``tag_q`` 32, 32, 32 x 14    Entry e at index e.
``u_local.u_hist.buf_q``, ``spec_q``, ``commit_q``  32 x 64, 32 x 6,
                                                    32 x 6
=================================================== ================== ==========================================

A committed taken call or return gives one event cycle, in commit order,
seen in the registers from the next cycle.

Limitations
-----------

* The local history tracks 32 branches that TAGE-SC mispredicted, from their
  first commit, and branches of one ``ltag`` share an entry.
* The local lookup meets the clock by 43 ps in ``make synth-lvf_bpu``, and
  ``make synth`` has not been run with it.
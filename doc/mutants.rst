Mutants
=======

Each row of the mutant table is a deliberate test bug: one RTL line replaced
by a faulty one. The fault is applied to a copy of the tree under the build
folder, never to the sources, and the row's test is run on that copy. A row
is killed when a check of the testbench or the reference model fails on the
copy. The table holds 30 rows at a time, drawn across the units, and it is
kept in ``dv/mutants/mutants.tsv``.

The table
---------

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``M`` and three digits, given in the order of the draws
   * - ``unit``
     - the folder under ``rtl`` that the line was drawn from
   * - ``file``, ``line``
     - where the line stood when it was drawn
   * - ``old``, ``new``
     - the whole line before and after the fault, indentation included
   * - ``kind``
     - ``control`` or ``data``
   * - ``test``
     - what decides the row (see `Deciding a row`_)

The table is committed before its rows are run. A row leaves it only when
its copy does not build or when its line is gone from the source. A later
draw only appends rows, with new numbers, so a number is never reused (M007
left the table because its copy did not build, and M031 was drawn in its
place).

A line that edits above it have moved is still found. When the line number no
longer holds ``old``, but ``old`` occurs exactly once in the file, the row is
applied there and the run prints the new line number. When ``old`` is gone or
occurs more than once, the row fails as stale.

Drawing rows
------------

``dv/mutants/draw_mutants.py`` draws the rows of one unit and appends them to
the table, for example::

   python3 dv/mutants/draw_mutants.py --unit ifu --count 6 --test top_random_1

The candidates are the lines of ``rtl/UNIT/*.sv`` to which at least one
operator applies, less the lines that already have a row. Declarations,
comments, block keywords, loop and case headers, assertions, functions and
generate blocks are never candidates. A line is control logic when it
holds a condition, a comparison, ``?``, ``&&``, ``||`` or a name such as
``valid``, ``ready``, ``ptr`` or ``redirect``, and data otherwise. Half of a
unit's rows (rounded up) come from control lines and the rest from data
lines.

``shuf`` draws the lines with a random source seeded by the unit name, and it
picks each line's operator among those that apply with a source seeded by the
file and line, so a draw can be repeated exactly. ``--file-test FILE=TEST``
gives the rows of one file a test of their own.

Operators
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``invert-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap-equality``
     - ``==`` and ``!=`` are swapped
   * - ``swap-logical``
     - ``&&`` and ``||`` are swapped
   * - ``swap-bitwise``
     - ``&`` and ``|`` are swapped
   * - ``step-constant``
     - the first constant on the right side steps by one, a 1-bit literal
       flips, and ``'0`` and ``'1`` swap
   * - ``drop-term``
     - the last whole term of an ``&&`` or ``||`` chain is dropped
   * - ``negate-rhs``
     - the right side of an assignment becomes ``~(...)``
   * - ``swap-plus-minus``
     - ``+`` and ``-`` are swapped
   * - ``swap-relational``
     - ``<`` becomes ``<=`` and ``>`` becomes ``>=``

Deciding a row
--------------

``dv/mutants/run_mutant.sh ID DIR`` copies the sources into ``DIR/tree``,
replaces the row's line in the copy, and decides the row by its ``test``
column. The result goes to ``DIR/result`` and the messages to
``DIR/run.log``.

.. list-table::
   :header-rows: 1

   * - ``test``
     - Run
     - Passes when
   * - a test name
     - ``make test-NAME`` in the copy, every seed
     - a seed fails a check: ``killed by NAME``
   * - ``equiv:JOB``
     - the equivalence checker proves the copy's design against the
       original sources
     - the proof completes: ``proved equivalent (JOB)``
   * - ``waived``
     - the test named for the row in ``dv/mutants/waivers.tsv``, if any
     - the test kills the row, or it survives and the row is reported as
       ``waived (reason)``

The following never pass: a copy that does not build, a simulator time-out or
crash (the testbench's own cycle watchdog is a check and does kill), a test
that did not run, a stale line, a proof that finds a difference, ends
undecided or runs out of time, and a missing file list or verdict. A waived
row counts as written down, not as killed. At most two rows may be waived,
and each must have a reason. When more rows are waived, every row fails.

An equivalence job ``JOB`` names a top module and its file list,
``dv/mutants/equiv/JOB.f``, whose paths count from the root of the tree. The
job writes a reference of the original sources, synthesizes the mutated copy,
and proves the netlist against the reference with one clock, ``clk``. The
proof starts both designs from any state, applies one cycle of reset
(``rst_n`` low), and claims that from then on the mutated netlist gives the
same value as the original at every output in every cycle, for every input
sequence, with the RAM macros compared at their pins. Registers are not
paired by name, so a mutation that changes only unread state can pass. The work stays in ``DIR/equiv``, and
``DIR/equiv/verdict`` holds the outcome. The commands are in
``tools/mutant_equiv.sh``, which needs the library settings that the Makefile
exports, so you run a job through ``make``.
``MUTANT_EQUIV_TIMEOUT`` (1,800 s) bounds synthesis and the proof.

.. list-table::
   :header-rows: 1

   * - Job
     - Top
     - File list
   * - ``lvf_fetch_rq``
     - ``lvf_fetch_rq``
     - the common and memory-side lists
   * - ``lvf_bpu``
     - ``lvf_bpu``
     - the common and BPU lists
   * - ``lvf_ifu_ftq_pair``
     - ``lvf_ifu_ftq_pair`` (``dv/mutants/equiv``), the FTQ and the IFU joined
       as in ``lvf_top``, so the port between them is inside the design
     - the common, BPU, FTQ and IFU lists and the pair

``dv/mutants/waivers.tsv`` has one line a waived row, with the columns
``id``, ``test`` (the row's original test, or ``-``) and ``reason``.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make mutants``
     - every row of the table
   * - ``make mutants-ci``
     - the rows of the units in ``dv/mutants/units_in_ci.txt``
   * - ``make build/mutants/M020/result``
     - one row

Each row prints what it runs and a result line, and the goal ends with the
summary ``N passed, N failed``. A row's results are in ``build/mutants/ID``.
Rows run in parallel under ``make -j``.

A unit joins ``units_in_ci.txt`` in the landing where its own tests first
pass. Every unit is in it now: ``common``, ``mem``, ``bpu``, ``commit``,
``regs``, ``ifu`` and ``ftq``, so ``make mutants-ci`` runs every row.

Results
-------

The outcomes below are from one ``make -j8 mutants-ci`` run, which runs every
row, on the tree that adds ``top_stale_target``, the equivalence job of M009
and the waivers.

.. list-table::
   :header-rows: 1
   :widths: 8 8 8 10 66

   * - Row
     - Unit
     - Kind
     - Outcome
     - Test, or waiver reason
   * - M001
     - common
     - control
     - killed
     - ``fifo``
   * - M002
     - common
     - control
     - killed
     - ``fifo``
   * - M003
     - common
     - data
     - killed
     - ``plru``
   * - M004
     - mem
     - control
     - killed
     - ``mem_itlb_modes``
   * - M005
     - mem
     - control
     - killed
     - ``mem_fill_wait``
   * - M006
     - mem
     - control
     - killed
     - ``mem_random``
   * - M008
     - mem
     - data
     - killed
     - ``mem_random``
   * - M009
     - mem
     - data
     - proved equivalent
     - ``equiv:lvf_fetch_rq``
   * - M010
     - bpu
     - control
     - killed
     - ``bpu_random``
   * - M011
     - bpu
     - control
     - killed
     - ``bpu_random``
   * - M012
     - bpu
     - control
     - killed
     - ``bpu_full_restore``
   * - M013
     - bpu
     - data
     - waived
     - ``bpu_random`` survives. s3 owns no predictor until TAGE-SC is built, so ``s3_override`` is always 0 and ``s3_oldest_q`` is never read.
   * - M014
     - bpu
     - data
     - killed
     - ``bpu_random``
   * - M015
     - commit
     - control
     - killed
     - ``top_random_1``
   * - M016
     - commit
     - data
     - killed
     - ``top_random_1``
   * - M017
     - regs
     - control
     - killed
     - ``top_registers``
   * - M018
     - regs
     - data
     - killed
     - ``top_registers``
   * - M019
     - ifu
     - control
     - killed
     - ``top_random_1``
   * - M020
     - ifu
     - control
     - killed
     - ``top_stale_target``
   * - M021
     - ifu
     - control
     - waived
     - ``top_random_1`` survives. While F4 and F5 hold no open block the IFU reads nothing from the check port that ``chk_ptr`` addresses.
   * - M022
     - ifu
     - data
     - killed
     - ``top_random_1``
   * - M023
     - ifu
     - data
     - killed
     - ``top_split_fault``
   * - M024
     - ifu
     - data
     - killed
     - ``top_random_1``
   * - M025
     - ftq
     - control
     - killed
     - ``ftq_random``
   * - M026
     - ftq
     - control
     - killed
     - ``ftq_random``
   * - M027
     - ftq
     - control
     - killed
     - ``ftq_random``
   * - M028
     - ftq
     - data
     - killed
     - ``ftq_random``
   * - M029
     - ftq
     - data
     - killed
     - ``ftq_random``
   * - M030
     - ftq
     - data
     - killed
     - ``ftq_random``
   * - M031
     - mem
     - control
     - killed
     - ``mem_random``

Of the 30 rows, 27 are killed, 1 is proved equivalent and 2 are waived.

M009 survives ``mem_random`` and is proved equivalent by the job
``lvf_fetch_rq``. The flag that it inverts, written when a request is pushed,
is never read before F2 loads it again. The same job reports M005 as not
equivalent, so it does tell the two apart.

M012 was killed by ``bpu_history`` when the row was drawn, but the stimulus
of that test changed with later edits of the BPU testbench, and its first
two seeds no longer reach a wrong second history bit that leaves the fold
window. ``bpu_full_restore``, which restores history at the oldest entry of
a full queue of two-branch blocks, kills it on both seeds. ``bpu_history``
now runs four seeds, and seed 3 also kills it.

M020 is killed by ``top_stale_target``. Its program trains the FTB on a
``jal`` and on a taken branch, rewrites the target, executes ``fence.i``
(which leaves the FTB as it is) and runs the code again, so the FTB predicts
the old target and the check stage must redirect to the new one. The
reference model checks the target of every direct jump and taken branch that
the back end resolves against the instruction's own offset. With the fault,
the IFU redirect sends the complement of the target, the back end reads it as
the entry's prediction, and the model reports
``direct control-flow op 80000348 is predicted taken to ffffffff7ffffc9f, its
target is 80000360``. The same program also puts an unpredicted ``jal`` ahead
of a trained one.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Only M009 is decided by an equivalence job. The equivalence checker gave no
answer for M013 on ``lvf_bpu`` within 1,200 s, nor for the unmutated BPU
netlist against its own sources within 300 s, and none for M021 on
``lvf_ifu_ftq_pair`` within 600 s. A second try on M021, with every register
kept by synthesis and the registers compared one to one, gave no answer within
600 s either, because most registers of the reference found no partner by
name. eqy was tried on M013 with the whole
``lvf_top``, and it did not finish partitioning the design within 25
minutes. Both rows are waived for these reasons, and the waivers give the
argument for each:

* M013: s3 owns no predictor until TAGE-SC is built, so ``s3_override``
  compares the s3 prediction with itself and is always 0. The history then
  never restarts from s3, and ``s3_oldest_q`` is never read. The row needs a
  test once s3 can override.
* M021: the idle arm sets ``chk_ptr`` when F4 holds no block and F5 holds
  none whose prediction is still open. In the FTQ, ``chk_ptr`` only addresses
  combinational reads (``chk_pred``, ``chk_written`` and ``chk_final``), and
  the IFU uses those only with a valid block in F4 or an open prediction in
  F5. No register or output therefore depends on ``chk_ptr`` in the idle arm.

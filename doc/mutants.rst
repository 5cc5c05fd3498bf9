Mutants
=======

Each row of the mutant table is a deliberate test bug: one RTL line replaced
by a faulty one. The fault is applied to a copy of the tree under the build
folder, never to the sources, and the row's test is run on that copy. A row
is killed when a check of the testbench or the reference model fails on the
copy. The first 30 rows were drawn across the units, and each unit built
later added rows of its own in the landing where its tests first passed. The
table is kept in ``dv/mutants/mutants.tsv``.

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
draw only appends rows, with new numbers, so a number is never reused. The
draw script keeps the last number it gave in ``dv/mutants/last_drawn.txt``
for that reason. M007 and M052 left the table because their copies did not
build, and M004, M017, M021, M031 and M033 left it because later RTL removed
their lines.

A line that edits above it have moved is still found. When the line number no
longer holds ``old``, but ``old`` occurs exactly once in the file, the row is
applied there and the run prints the new line number. When ``old`` is gone or
occurs more than once, the row fails as stale.

When later edits leave ``old`` on more than one line of its file, the row's
line number is moved by hand to the line that holds the same statement, so
that the row applies there (M009, M011, M020 and M043).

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
   * - ``lvf_prefetch``
     - ``lvf_prefetch``
     - the common and memory-side lists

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
``regs``, ``ifu``, ``ftq`` and ``uop``, so ``make mutants-ci`` runs every
row.

Results
-------

The outcomes below are from one ``make -j3 mutants`` run on the tree of this
landing.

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
     - killed
     - ``bpu_tage_on``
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
   * - M032
     - bpu
     - control
     - killed
     - ``tage_random``
   * - M034
     - bpu
     - data
     - killed
     - ``tage_random``
   * - M035
     - bpu
     - data
     - killed
     - ``tage_random``
   * - M036
     - bpu
     - control
     - killed
     - ``top_ras_calls``
   * - M037
     - bpu
     - data
     - killed
     - ``top_ras_calls``
   * - M038
     - bpu
     - control
     - killed
     - ``top_ittage``
   * - M039
     - bpu
     - data
     - killed
     - ``top_ittage_long``
   * - M040
     - uop
     - control
     - killed
     - ``top_uop_paths``
   * - M041
     - uop
     - control
     - killed
     - ``top_uop_paths``
   * - M042
     - uop
     - data
     - waived
     - ``top_uop_smc`` survives, see below
   * - M043
     - mem
     - control
     - killed
     - ``top_pf_reserve``
   * - M044
     - mem
     - data
     - proved equivalent
     - ``equiv:lvf_prefetch``
   * - M045
     - regs
     - control
     - killed
     - ``top_perf_counters``
   * - M046
     - regs
     - data
     - killed
     - ``top_perf_counters``
   * - M047
     - bpu
     - control
     - killed
     - ``local_alias``
   * - M048
     - bpu
     - control
     - killed
     - ``local_random``
   * - M049
     - bpu
     - data
     - killed
     - ``tage_random``
   * - M050
     - bpu
     - data
     - killed
     - ``local_random``
   * - M051
     - ifu
     - control
     - killed
     - ``top_uop_fusion``
   * - M053
     - uop
     - control
     - killed
     - ``top_uop_fence_loop``
   * - M054
     - uop
     - data
     - killed
     - ``top_uop_fence_fill``
   * - M055
     - mem
     - control
     - killed
     - ``mem_fill_wait``
   * - M056
     - mem
     - data
     - killed
     - ``mem_prefetch``
   * - M057
     - regs
     - control
     - killed
     - ``top_registers``
   * - M058
     - regs
     - data
     - killed
     - ``top_direction``

Of the 51 rows, 48 are killed, 2 are proved equivalent and 1 is waived.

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

M013 was waived while s3 owned no predictor. With TAGE-SC at s3,
``bpu_tage_on`` kills it, because the history after an s3 override is
wrong with the fault.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

M009 and M044 are decided by equivalence jobs. M009 inverts a flag of the
request queue that is never read before F2 loads it again. M044 inverts the
input of a lint sink of the prefetcher, which nothing reads. Earlier, the
equivalence checker gave no answer for M013 on ``lvf_bpu`` within 1,200 s,
nor for the unmutated BPU netlist against its own sources within 300 s, and
eqy did not finish partitioning the whole ``lvf_top`` within 25 minutes. For
M042 on ``lvf_uop_cache`` it gave no answer within 360 s. One row is
waived, and its waiver gives the argument:

* M042: the fault gives ``clear_all_q`` the reset value 1, so the micro-op
  cache clears every line in the first cycle after reset. Reset has already
  cleared every valid bit, no fill can be written in that cycle, and a
  lookup in it finds no valid way either way, so no register or output
  changes. ``top_uop_paths`` cannot decide the row, because its seed 1 fails
  with and without the fault (a known issue).

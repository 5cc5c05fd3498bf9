Mutants
=======

Each row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one RTL line
replaced by a faulty one, applied to a copy under the build folder, never to
the sources. Waivers are in ``dv/mutants/waivers.tsv`` (``id``, ``test``,
``reason``).

The table
---------

The columns are ``id`` (``M`` and three digits), ``unit`` (the folder under
``rtl``), ``file``, ``line``, ``old`` and ``new`` (whole lines), ``kind``
(``control`` or ``data``) and ``test``. Rows are committed before they run
and only appended, so a number is never reused (``last_drawn.txt`` keeps the
last). A row leaves only when its copy does not build (M007, M052, M059) or its line is
gone (M004, M017, M019, M021, M031, M033, M050).
When ``line`` no longer holds ``old`` but ``old`` occurs once in the file,
the row applies there. Otherwise it fails as stale, and its line number
is moved by hand to the line that holds the same statement (M009, M011,
M018, M020, M043).

Drawing rows
------------

``python3 dv/mutants/draw_mutants.py --unit UNIT --count N --test TEST``
appends rows for one unit. Candidates are the lines of ``rtl/UNIT/*.sv``
without a row that an operator applies to, less declarations, comments,
block keywords, loop and case headers, assertions, functions and generate
blocks. A line with a condition, comparison, ``?``, ``&&``, ``||``, or a name
such as ``valid``, ``ready``, ``ptr`` or ``redirect`` is control, and half
the rows (rounded up) are control. Seeds from the unit name, file and line
make a draw repeatable. ``--files`` limits a draw to given files and
``--changed-since REF`` to lines changed since a git revision.

=====================  ==================================================
Operator               Fault
=====================  ==================================================
``invert-condition``   ``if (c)`` becomes ``if (!(c))``
``swap-equality``      ``==`` and ``!=`` swap
``swap-logical``       ``&&`` and ``||`` swap
``swap-bitwise``       ``&`` and ``|`` swap
``step-constant``      the first right-side constant steps by one, a 1-bit
                       literal flips, ``'0`` and ``'1`` swap
``drop-term``          the last term of an ``&&`` or ``||`` chain drops
``negate-rhs``         the right side becomes ``~(...)``
``swap-plus-minus``    ``+`` and ``-`` swap
``swap-relational``    ``<`` becomes ``<=``, ``>`` becomes ``>=``
=====================  ==================================================

Deciding a row
--------------

``dv/mutants/run_mutant.sh ID DIR`` applies the row to ``DIR/tree`` and
writes ``DIR/result``. A test name runs ``make test-NAME`` on the copy and
kills the row when a seed fails a check. ``equiv:JOB`` passes when the
equivalence checker proves the copy equal to the original. ``waived`` runs
the waiver's test, if any, and reports ``waived (reason)`` when it survives.
A build error, a simulator time-out or crash, a test that did not run, a
stale line, a missing file and an undecided or failed proof never pass. The
testbench's cycle watchdog kills. More than two waivers, or one without a
reason, fail every row.

A top-level program that does not build (for example without the cross
compiler) makes every seed fail in the reference model's loader. The script
reports that run as a build failure, never as a kill.

A job names a top module and ``dv/mutants/equiv/JOB.f``. From any state and
one reset cycle, the proof claims equal outputs in every cycle for every
input, with RAM macros compared at their pins and registers not paired by
name. Jobs run through ``make`` (commands in ``tools/mutant_equiv.sh``)
within ``MUTANT_EQUIV_TIMEOUT`` (1,800 s). The jobs are ``lvf_fetch_rq``,
``lvf_bpu``, ``lvf_prefetch``, ``lvf_uop_cache``, ``lvf_ifu_ftq_pair`` (the
FTQ and IFU as joined in ``lvf_top``) and ``lvf_regs_apb`` (the registers
behind a legal APB master). For ``lvf_uop_cache``, synthesis of the copy
keeps every register of the source (``MUTANT_EQUIV_KEEP_REGISTERS``),
because the checker found no relation between the registers once synthesis
had merged twin registers. The claim is the same as for the other jobs.

``make mutants`` runs every row, ``make mutants-ci`` the units in
``units_in_ci.txt`` (all of them), and ``make build/mutants/M020/result``
one row.

Results
-------

In the last full ``make mutants``, 59 of the 64 rows were killed, 3 were
proved equivalent and 2 were waived. M072 was proved equivalent after that
run (``make build/mutants/M072/result``), so the table now has 4 rows
decided by proof and 1 waiver. M060 to M064 were first run before they
were committed, against the rule above. M025 left the table when the FTQ's
fetch request moved into registers, and M019 when the IFU's held redirect
fetch was removed, because their lines are gone.

M075 makes the micro-op cache's skid register load in the cycles without a
lookup. It survives ``top_uop_paths``, ``top_uop_collide``,
``top_uop_loops`` and ``top_random_1``. ``top_latency_uop`` kills it (seed 2
hangs until the testbench's watchdog) since its program sends redirects to
sixteen blocks of one micro-op cache set, so the row names that test.

* M009 (``equiv:lvf_fetch_rq``) inverts a request-queue flag that F2 loads
  again before any read.
* M044 (``equiv:lvf_prefetch``) inverts the input of a lint sink.
* M062 (``equiv:lvf_regs_apb``) changes the reset value of the registered
  write data, which every setup phase loads before it is read.
* M072 (``equiv:lvf_uop_cache``) casts a way index below 4 to four bits
  instead of two before the 2-bit row takes it, which changes no bit. The
  proof covers the whole micro-op cache with its RAM macros at their pins.
* M042 is waived with the reason in ``waivers.tsv``. It makes the micro-op
  cache clear every line in the first cycle after reset, when none is valid.
  It survives ``top_uop_reset`` and ``top_uop_paths``, and the checker gave
  no answer within ``MUTANT_EQUIV_TIMEOUT=3600``.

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
last). A row leaves only when its copy does not build or its line is gone,
and a row whose line moves to another line or file keeps its fault there.
When ``line`` no longer holds ``old`` but ``old`` occurs once in the file,
the row applies there. Otherwise it fails as stale, and its line number
is moved by hand to the line that holds the same statement. The section
History of the table lists the rows that left, came back or moved.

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
equivalence checker proves the copy equal to the original, and
``sby:JOB`` when the open formal tools do (below). ``waived`` runs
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
No row uses ``lvf_ifu_ftq_pair``. On the current sources it reports an
unchanged copy as different, with 6,890 registers left without a partner,
so it cannot prove a row until that is mended.

A ``sby:JOB`` row is proved by SymbiYosys with the settings in
``dv/mutants/sby/JOB.conf``, within ``MUTANT_PROOF_TIMEOUT`` (900 s), for a
row on which the equivalence checker gave no answer. Both copies are read
without optimization, their RAM macros are black boxes compared at their
pins, and the original's registers feed both copies, so each step starts from
one state. The proof claims by k-induction that outputs, macro pins and every
register agree in every cycle for every input, reset included. A register
that the job leaves unpaired keeps its own value in each copy and need only
start equal, and a cover must show the two values differ, so a job cannot
leave out the cycles in which the fault acts. eqy was tried first on the
micro-op cache and did not finish.

``make mutants`` runs every row, ``make mutants-ci`` the units in
``units_in_ci.txt`` (all of them), and ``make build/mutants/M020/result``
one row.

Results
-------

``make mutants`` ends with a line that counts how each row was decided, and
the CI run prints it again. On this table it gives 71 rows: 66 are killed, 5
are proved equivalent and none is waived.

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
* M042 (``sby:lvf_uop_cache_clear``) gives ``clear_all_q`` the reset value 1,
  so the micro-op cache clears every line in the first cycle after reset,
  when reset has already cleared every valid bit and the fill's write stage.
  The proof leaves ``clear_all_q`` unpaired and needs two steps. The
  equivalence checker gave no answer on it: within 3,600 s on the job
  ``lvf_uop_cache``, within 1,800 s with every register kept, and within
  1,540 s on a smaller top of the context, state, lookup and fill modules
  tried outside the table. The row was waived until this proof.

History of the table
--------------------

Seven rows had left the table as "line gone" while the job of their line
stayed in the design (the line of M017 was unchanged, and the text of M033
still occurred once in its file). They are back at the end of the table under
their own numbers, each with its old fault on the line that now does the
job. All seven are killed.

=====  =====================================================================
Row    Where the fault is now
=====  =====================================================================
M004   The sv48 term drops from the ITLB's same-page compare, which now
       compares each walk slot (``slot_same_page``) instead of the response.
M017   Same line as before, which M057 also mutates.
M021   The idle arm ``chk_ptr = '0`` is gone. ``chk_ptr`` now takes
       ``next_ptr_q`` whenever F5 holds no open prediction, which covers the
       idle case and the block about to enter F5, and the row inverts that
       arm. The old fault survived because nothing read the idle arm, so the
       new row is a stronger fault than the one that was waived.
M025   The start PC to the IFU now leaves the FTQ's registered send stage
       (``lvf_ftq_send.sv``).
M031   The request queue's kill is now two terms, and the row drops both, as
       the old row dropped the one kill term.
M033   Same statement, which now selects the clearing walk's write of whole
       TAGE words, useful bits included.
M050   The OR that selected the hit entry's outcome buffer for the s2 lookup
       now selects the entry's hashed row, and the row turns the first
       table's OR into an AND.
=====  =====================================================================

These rows stay out:

* M007 (a page-fault cause inverted in ``lvf_itlb.sv``) and M052 (an end kind
  inverted in ``lvf_ifu_check.sv``) do not build, which a rerun on the
  current sources confirms. M031 was drawn when M007 left.
* M019 inverted the load of the IFU's held redirect fetch, which left the
  design with its register. An assertion now requires every redirect fetch
  to be taken in its own cycle.
* A counter row first numbered M059 (``sel_q <= ~(REG_NONE)`` in
  ``lvf_regs.sv``) was run before it was committed, did not build, and was
  dropped, and the draw was repeated. Its text was recovered by repeating
  the seeded draw, and it still does not build. M060 to M064 of the same
  draw were also first run before they were committed.

No fault was rewritten. Three draws on parallel lines of work used M059 to
M064 alike, and on merging, the local history's rows became M065 to M070 and
the micro-op cache's rows M071 to M075 (so the waiver first given to M060
was M072's). Rows whose file was split moved to the new file by hand (M011 to
``lvf_bpu_core.sv``, and M041, M042, M053, M054 and M075 to the micro-op
cache's submodules), and M018 followed a realigned line.

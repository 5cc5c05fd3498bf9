Layout
======

Each unit top and the TAGE-SC, FTB and ITTAGE parts of the BPU are laid out
alone on ASAP7 at 333 MHz. A unit passes when every net is routed, the
router leaves no DRC violation, no slack is negative at the WC and BC
corners, and the routed netlist is proved equal to the RTL. The rest of the
BPU is laid out as ``lvf_bpu_core``, which ``make pnr`` takes up whenever
``rtl/bpu/lvf_bpu_core.sv`` exists. The FTQ is laid out at 8 of its 64
entries (``lvf_ftq_8``, ``ENTRIES`` set in synthesis).

Running the layout
------------------

Set ``FLOW_HOME`` to the flow scripts. Results go to ``build/layout/UNIT``.

=====================================  ======================================
Target                                 What it does
=====================================  ======================================
``make pnr-UNIT``                      one unit: synthesis, layout, figures
                                       and equivalence
``make pnr``                           every unit, the gate-level checks and
                                       the table
``make -j3 pnr-units NUM_CORES=2``     every unit, three at a time with two
                                       threads each, and the table
``make pnr-table``                     the table only
``make synth-kept``, ``layout-sdc``    the block with its units kept as
                                       hierarchy, and the port delays from it
``make pnr-gates-test``                ``top_straight`` on the block's
                                       synthesized netlist
``make pnr-gates-reset``               reset from X on that netlist
=====================================  ======================================

Settings
--------

Every unit uses ``syn/layout/config.mk`` (WC and BC corners) and
``syn/layout/UNIT.sdc``, which ``make layout-sdc`` generates from
``make synth-kept``. An internal input gets the latest and earliest arrival
at the unit's edge, and an internal output the setup and hold need of its
loads, with 100 ps added to each maximum and 20 ps taken off each minimum.
Ports of the whole block keep the uniform budgets of
``syn/layout/constraints.sdc`` (600/32 ps in, 600/-79 ps out), whose
minimums hold for the flip-flops of both corners (Synthesis guide,
Constraints). Delays count from the clock at one of
the unit's flip-flops, as the peers share the tree, and skew is held to
60 ps. There are no timing exceptions.

A path that enters a unit and leaves it again without a register (a
feed-through, such as the micro-op cache's ``u3_hit`` input through one gate
to its ``events`` output) would carry the margin at both ends. Both ports of
such a path therefore carry half of each margin (50 ps and 10 ps), so the
path carries one margin as a path between registers does. Because a port's
delay is the worst of its bits and paths, the two ends can still add up to
more than the block gives the feed-through. Where their sum leaves the path
less than its delay in ``make synth-kept`` plus 100 ps of the 2,940 ps that
the setup uncertainty leaves, both ends are cut by half the excess each. The
cut stops where the sum reaches the block's own budget for that path plus
100 ps. A feed-through with one end at the block's edge keeps its delays, as
the uniform budget has no margin. Every other port keeps its full margin.
The feed-throughs are listed, with their delay and slack in the block, in
the log of ``make layout-sdc`` and near the top of each unit's constraints.

To check a change of the generator, generate the constraints of the same
``make synth-kept`` run with the old and the new generator and compare them
with ``syn/layout/compare_port_delays.py OLD NEW --units "UNITS"``. It lists
the feed-throughs of each unit and fails when a delay is looser on a port that
is not on a feed-through, or looser by more than half a margin.
``syn/layout/macro_snap.tcl`` puts each RAM macro's pin edge on an M5 track,
or the router's vias come too near the supply straps. The 8-entry FTQ keeps
all 5,369 ports of ``lvf_ftq`` and takes its port delays, and its core
utilization is 40 % instead of 45 %. A unit laid out with the uniform budgets
instead of its generated port delays fails the table.

Synthesis keeps every register of the source in ``lvf_fetch_mem`` and
``lvf_ftq_8`` (``PNR_KEEP_REGISTERS``). Where synthesis merged registers, the
proof against the RTL of these two units gave no answer.

Equivalence
-----------

The routed netlist is proved equal to the RTL in two pieces. The layout
piece compares the routed netlist with the synthesized one register by
register, as layout keeps every register name. The RTL piece compares the
synthesized netlist with the RTL from one reset cycle on, with the registers
that the reset leaves unset free to start from any value. Where synthesis
merged registers, the RTL piece proves one way only (replace), so that each
power-up of the netlist acts as one of the RTL. A unit counts as equivalent
only when both pieces are proved, and a piece that gives no answer fails the
unit. Each piece leaves its run in ``build/layout/UNIT/equiv``.

Run time
--------

The machine has 8 cores and 23 GB, shared with other work, and the runs
below were made while its load average stood between 30 and 50. A layout
peaked at 1.1 GB (``lvf_ftq_8``), 2.8 GB (``lvf_fetch_mem``) and 2.7 GB
(``lvf_ifu`` in detailed routing), and a proof at 1.5 GB, so three units at
once fit beside the other work.

==============================================  =========  =======  ==========  ===============
Target                                          Threads    Synth.   Layout      Proof
==============================================  =========  =======  ==========  ===============
``make build/layout/lvf_ftq_8/run.txt`` (u)     3, alone   17 s     559 s       not run
``make pnr-lvf_ftq_8``                          2, of 3    74 s     1,485 s     133 s
``make build/layout/lvf_regs/run.txt``          2, of 3    16 s     509 s       72 s
``make -j3 pnr-units``, ``lvf_fetch_mem``       2, of 3    234 s    2,108 s     140 s
``make build/layout/lvf_ifu/run.txt``           3, alone   172 s    stopped     not run
                                                                    after 990 s
==============================================  =========  =======  ==========  ===============

"2, of 3" is ``NUM_CORES=2`` with three layouts running at once, (u) the
uniform budgets and merged registers, and the proof time covers both pieces.
The ``lvf_regs`` proof was run by the same script after its layout, with
figures as in the table below. Beside two others, ``lvf_ftq_8`` took 2.7 times as long as alone, so under
this load three at a time gained little. Scaled from these runs by cell
count, one unit at a time takes about two and a half hours before the
gate-level checks, which is more than 75 minutes, and the whole
``make pnr`` was not run. The other units were not timed here.

TAGE-SC and the micro-op cache place register file macros
(``fakeregfile_128x64``, ``fakeregfile_32x46``), which have over 200 signal
pins on one vertical edge. The larger one has M4 supply straps 24 nm behind
its pins. Where the channel beside the pins was busy, the router landed the
via up from a pin at the pin's centre, off the M5 tracks, and its M4 landing
came 13 nm from a strap. Every such via is a fixed spacing violation, and
with an 8 um channel alone TAGE-SC still had 2,250 of them after five router
iterations. For these two units ``syn/layout/macro_pin_access.tcl`` runs
after the macro snap and blocks M5 over a 72 nm strip along each pin edge,
so every pin is led out on M4 to a track beside the macro, and the macros
get an 8 um halo on the pin side for these wires.

Synthesis of TAGE-SC leaves 13,625 register bits where its reference of the
RTL has 13,926. It removes the bits of ``u_tage.s1_pc_q`` and
``u_tage.s1_hist_q`` that the tag hash does not read (87), and merges 214
bits that load the same value as another, most of them the write masks of
the training write registers, whose bits of one counter are set together.
The routed netlist keeps the 13,625 bits of synthesis, so the router adds,
removes and copies no register. Reset mode asks both ways and can pair none
of the 301 bits, which is the count of registers without partner that
release 1.0 reported, and a proof of the synthesized netlist in reset mode
gave no answer in 1,200 s. The same netlist is proved equal in replace mode.
The proof therefore lists the registers of both designs and runs in replace
mode from the start where the netlist has fewer. The micro-op cache is
proved in the same way, as synthesis merges or removes 1,010 of its 15,775
register bits, most of them the per-way copies of the one-hot sets
(``u3_set_hot``, ``u_fill.fl_set_hot``) and the tag write mask.

Results
-------

Each row comes from ``make pnr-UNIT``, with slacks in picoseconds. (g) marks the generated port delays on this
release's RTL, (r) the uniform budgets with these settings before the
micro-op data read slices, (u) the uniform budgets from the clock root
without the skew limit and macro snap (``lvf_fetch_mem`` before the micro-op
lookup verdict), (o) delays generated from the RTL before this release's
timing fixes, (f) generated port delays on the RTL with the registered
fill data, and (e) estimated parasitics. Free registers start from any
value in the proof, which is one way (replace) where synthesis merged
registers.

====================  =======  ======  ===========  ==========  =====  =======  ===============
Unit                  Cells    Macros  Setup WC/BC  Hold WC/BC  DRC    Routed   Equivalence
====================  =======  ======  ===========  ==========  =====  =======  ===============
lvf_regs (g)          9,692    0       225 / 473    54 / 25     0      all      equivalent
lvf_ittage (g)        6,152    6       705 / 838    78 / 10     0      all      equivalent
lvf_commit (g)        13,584   0       374 / 467    54 / 21     0      all      replace
lvf_ftb (r)           23,435   24      649 / 1197   40 / 25     0      all      equivalent [1]_
lvf_ftq_8 (g)         52,655   0       -47 / 26     54 / 18     0      all      equivalent
lvf_ibuf (u)          92,908   0       1564 / 1650  27 / 16     0      all      equivalent
lvf_uop_cache (g)     73,268   46      -120 / -66   23 / 9      0      all      replace
lvf_fetch_mem (f)     153,249  40      -121 / 136   34 / 8      0      all      replace
lvf_ifu (o, e)        122,562  46      -381 / --    --          3,218  84 open  not run
lvf_tage_sc (g)       59,092   16      175 / 415    64 / 22     0      all      replace
====================  =======  ======  ===========  ==========  =====  =======  ===============

.. [1] With the pulse rule off, because ``s1_entry[100]`` can pulse between
   edges.

Known issues
------------

1. Only ``lvf_regs``, ITTAGE, ``lvf_commit`` and TAGE-SC pass every check
   with the generated port delays on this release's RTL.
2. The IFU's router stopped with 84 open nets and 3,218 DRC violations, and
   ``ftq.wb_redirect`` (from ``f5_pred`` into the FTQ with no register
   between) missed setup by 381 ps after global route. The IFU holds the
   micro-op cache and its 46 register file macros. In ``make pnr-lvf_ifu`` on
   the release RTL the macro placer put a column of them through the
   middle of the 252 um die, global routing left 99 gcell edges over
   capacity (93 on M6, 67 within 50 um of that column), and the first
   detailed routing pass left 24,845 violations (12,556 M2 spacing, 4,415 M4
   spacing at the macro pin layer, 2,071 M5 shorts). That run was stopped
   there, and no other utilization or macro halo was tried. The IFU should
   be laid out without the micro-op cache, which ``lvf_uop_cache`` covers as
   a unit of its own. This needs a layout top of the IFU's own logic with
   the cache's ports at its edge, which is an RTL change.
3. The micro-op cache missed setup by 120 ps (WC) and 66 ps (BC) in the
   table above, on the path from the ``u3_hit`` input through one AND gate
   to ``events[1]``, because that run gave a feed-through the margin at both
   ends. With the constraints that the new generator makes from a
   ``make synth-kept`` of the RTL before the registered writeback, sta on the netlist of ``make synth-lvf_uop_cache``
   gives this path 98 ps of setup slack before layout (2,227 ps in, 572 ps
   out), where the previous generator gave -270 ps on the same netlists. The
   unit has not been laid out again. The same sta run has a worst setup slack
   of -433 ps, from ``lookup_vaddr[8]`` to ``u_lookup.u1_written``, with
   either generator, as synthesis of the unit alone uses the uniform budgets.
   The event cannot be registered, because the testbench times the micro-op
   hit latency by it.
4. ``lvf_bpu_core`` has not been laid out, as its RTL landed after these
   runs. At about 180,000 cells (``lvf_bpu`` less its three parts in
   ``make synth-lvf_bpu`` of the release) it is expected to be within the
   size of one run, and it has no size setting of its own.
5. The full-size FTQ's back-end redirect path is timed only in synthesis.
6. ``make synth-kept`` misses by 250 ps (740 ps on the release) on paths
   that the flat block meets, so the port delays are pessimistic for the BPU
   parts, the IFU and the FTQ, and the 100 ps wire margin is a chosen value.
7. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.
8. With the generated port delays, ``lvf_ftq_8`` misses setup at WC by 47 ps
   on ``ifu.wb_redirect`` to ``ifu.flush``, whose input delay is 1,619 ps.
   The run predates the registered writeback, which removes that path.
9. ``lvf_fetch_mem`` with the fill data registered per RAM routes every net
   with no DRC violation and is proved equal to its RTL (the RTL piece one
   way, as synthesis removed 135 register bits that nothing reads). It
   misses setup at WC by 121 ps on one path through the unit, from
   ``ifu.kill_ptr`` to ``ifu.req_ready``, whose generated budgets leave
   384 ps for 478 ps of logic. On the release RTL it missed by 157 ps from
   the MSHR fill buffer into the data RAMs, which the registered fill data
   removes.
10. The rows come from runs on RTL of several commits, not from one
    ``make pnr`` on one commit, and the port delays of every row come from
    the release's ``make synth-kept``.
11. Every committed port delay file, ``lvf_bpu_core``'s included, comes
    from one ``make synth-kept`` of this commit's RTL.
    ``compare_port_delays.py`` fails on ``lvf_ftq``'s file of both
    generations, because ``ifu.flush`` ends two feed-throughs and is cut
    for each, which leaves ``ifu.wb_valid`` to ``ifu.flush`` 130 ps where
    the rule gives 100 ps. The delay is tighter than the rule, not looser.
12. The minimum delays of internal ports come from ``make synth-kept``,
    which is timed at SS only, and layout applies them at BC as well. At BC
    the peers' flip-flops and gates are about twice as fast (``DFFHQNx1``
    switches in 32 ps against 69 ps at SS), so the hold check of an internal
    input at BC assumes a later arrival than a peer gives, on most paths by
    more than the 20 ps margin. Hold at the internal inputs is therefore not
    signed off at BC. The ports of the whole block take minimums that hold
    at both corners.

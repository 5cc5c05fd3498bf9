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

The machine has 8 cores and 23 GB, shared with other work. The eight units
of this commit were laid out two at a time with two threads each, the next
started as one ended, and all eight took 22 minutes from the first start to
the last proof. The load average read 7 to 10 during these runs, and 30 to
50 during the earlier runs of ``lvf_ftq_8`` and the IFU. A run peaked at
3.8 GB (``lvf_bpu_core``), 3.0 GB (``lvf_fetch_mem``) and 2.7 GB (``lvf_ifu``
in detailed routing), so three units at once fit beside the other work.

==============================================  =========  =======  ================  =======
Target                                          Threads    Synth.   Layout            Proof
==============================================  =========  =======  ================  =======
``make pnr-lvf_bpu_core``                       2, of 2    44 s     566 s             214 s
``make pnr-lvf_fetch_mem``                      2, of 2    19 s     423 s             80 s
``make pnr-lvf_ibuf``                           2, of 2    10 s     218 s             65 s
``make pnr-lvf_tage_sc``                        2, of 2    11 s     166 s             33 s
``make pnr-lvf_ftb``                            2, of 2    3 s      88 s              149 s
``make pnr-lvf_commit``                         2, of 2    2 s      76 s              7 s
``make pnr-lvf_regs``                           2, of 2    2 s      74 s              8 s
``make pnr-lvf_ittage``                         2, of 2    1 s      150 s             3 s
``make build/layout/lvf_ftq_8/run.txt`` (u)     3, alone   17 s     559 s             not run
``make pnr-lvf_ftq_8``                          2, of 3    74 s     1,485 s           133 s
``make build/layout/lvf_ifu/run.txt``           3, alone   172 s    stopped at 990 s  not run
==============================================  =========  =======  ================  =======

"2, of 2" is ``NUM_CORES=2`` with two layouts running at once and "2, of 3"
with three, (u) the uniform budgets and merged registers, and the proof time
covers both pieces. Beside two others, ``lvf_ftq_8`` took 2.7 times as long
as alone, so under a load of 30 to 50 three at a time gained little. The
whole ``make pnr`` was not run, and the micro-op cache was not timed here.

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

Synthesis of TAGE-SC leaves 13,699 register bits where its reference of the
RTL has 14,083, as it removes bits that nothing reads and merges bits that
load the same value as another. On the release's RTL the removed bits were
those of ``u_tage.s1_pc_q`` and ``u_tage.s1_hist_q`` that the tag hash does
not read, and most merged bits were the write masks of the training write
registers, whose bits of one counter are set together. The routed netlist
keeps the register bits of synthesis, so the router adds, removes and copies
no register. On the release's netlist reset mode could pair none of the
301 bits without partner, and a proof in reset mode gave no answer in
1,200 s, where the same netlist is proved equal in replace mode. The proof
therefore lists the registers of both designs and runs in replace mode from
the start where the netlist has fewer. The micro-op cache is
proved in the same way, as synthesis merges or removes 1,010 of its 15,775
register bits, most of them the per-way copies of the one-hot sets
(``u3_set_hot``, ``u_fill.fl_set_hot``) and the tag write mask.

Results
-------

Each row comes from ``make pnr-UNIT``, with slacks in picoseconds. (n)
marks this commit's RTL with its generated port delays, (g) the generated
port delays on this release's RTL, (o) delays generated from the RTL before
this release's timing fixes, and (e) estimated parasitics. Free registers
start from any value in the proof, which is one way (replace) where
synthesis merged registers.

====================  =======  ======  ===========  ==========  =====  =======  ===============
Unit                  Cells    Macros  Setup WC/BC  Hold WC/BC  DRC    Routed   Equivalence
====================  =======  ======  ===========  ==========  =====  =======  ===============
lvf_bpu_core (n)      200,258  0       500 / 604    27 / 20     0      all      replace
lvf_fetch_mem (n)     154,228  40      -165 / 99    19 / 15     0      all      replace
lvf_ibuf (n)          90,613   0       196 / 482    52 / 22     0      all      equivalent
lvf_tage_sc (n)       66,341   16      527 / 645    50 / 15     0      all      replace
lvf_ftb (n)           23,545   24      463 / 623    65 / 9      0      all      equivalent [1]_
lvf_commit (n)        14,009   0       328 / 377    59 / 15     0      all      replace
lvf_regs (n)          9,798    0       112 / 382    32 / 22     0      all      replace
lvf_ittage (n)        6,052    6       921 / 1012   57 / 29     0      all      replace
lvf_ftq_8 (g)         52,655   0       -47 / 26     54 / 18     0      all      equivalent
lvf_uop_cache (g)     73,268   46      -120 / -66   23 / 9      0      all      replace
lvf_ifu (o, e)        122,562  46      -381 / --    --          3,218  84 open  not run
====================  =======  ======  ===========  ==========  =====  =======  ===============

.. [1] With the pulse rule off, because ``s1_entry[115]`` can pulse between
   edges.

Known issues
------------

1. Of the eight units laid out on this commit's RTL, every one but
   ``lvf_fetch_mem`` passes every check (item 8).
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
4. The full-size FTQ's back-end redirect path is timed only in synthesis.
5. ``make synth-kept`` misses by 250 ps (740 ps on the release) on paths
   that the flat block meets, so the port delays are pessimistic for the BPU
   parts, the IFU and the FTQ, and the 100 ps wire margin is a chosen value.
6. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.
7. With the generated port delays, ``lvf_ftq_8`` misses setup at WC by 47 ps
   on ``ifu.wb_redirect`` to ``ifu.flush``, whose input delay is 1,619 ps.
   The run predates the registered writeback, which removes that path.
8. ``lvf_fetch_mem`` routes every net with no DRC violation and is proved
   equal to its RTL (the RTL piece one way, as synthesis removed 135
   register bits that nothing reads). It misses setup at WC by 165 ps on one
   path through the unit, from ``ifu.kill_ptr`` to ``ifu.req_ready``, which
   takes 495 ps in layout where its port delays (2,011 ps in, 572 ps out)
   leave 357 ps. The path takes 417 ps in ``make synth-kept`` with 36 ps of
   slack, so the generator cannot cut its ends further.
9. The rows of ``lvf_ftq_8``, the micro-op cache and the IFU come from runs
   on earlier RTL, with port delays from earlier runs of ``make synth-kept``
   and block minimums of 50 ps in and -30 ps out. The whole ``make pnr`` has
   not been run on one commit.
10. Every committed port delay file, ``lvf_bpu_core``'s included, comes
    from one ``make synth-kept`` of this commit's RTL.
    ``compare_port_delays.py`` fails on ``lvf_ftq``'s file of both
    generations, because ``ifu.flush`` ends two feed-throughs and is cut
    for each, which leaves ``ifu.wb_valid`` to ``ifu.flush`` 130 ps where
    the rule gives 100 ps. The delay is tighter than the rule, not looser.
11. The minimum delays of internal ports come from ``make synth-kept``,
    which is timed at SS only, and layout applies them at BC as well. At BC
    the peers' flip-flops and gates are about twice as fast (``DFFHQNx1``
    switches in 32 ps against 69 ps at SS), so the hold check of an internal
    input at BC assumes a later arrival than a peer gives, on most paths by
    more than the 20 ps margin. Hold at the internal inputs is therefore not
    signed off at BC. The ports of the whole block take minimums that hold
    at both corners.

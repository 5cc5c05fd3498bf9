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
The maximums come from timing the kept netlist at SS. The minimums must also
hold at BC, where the peers' cells are about twice as fast, so the same
netlist is timed a second time with the FF cell libraries. Each minimum is
the lower of the two corners' values, which is the earlier arrival of an
input and the larger hold need of an output's loads. The RAM macros have one
timing model, which both runs read. Ports of the whole block keep the
uniform budgets of ``syn/layout/constraints.sdc`` (600/32 ps in,
600/-79 ps out), whose minimums hold for the flip-flops of both corners
(Synthesis guide, Constraints). Delays count from the clock at one of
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

The machine has 8 cores and 23 GB, shared with other work. Every unit of
this commit was laid out with two threads (``NUM_CORES=2``), three or four
at a time beside simulations and coverage runs, with the load average
between 8 and 16. The seven units that do not belong to the BPU took 45
minutes from the first start to the last proof, and the four BPU parts
23 minutes.

==============================  =======  ==========
Target                          Synth.   Layout
==============================  =======  ==========
``make pnr-lvf_fetch_mem``      92 s     748 s
``make pnr-lvf_ifu``            64 s     734 s
``make pnr-lvf_bpu_core``       72 s     696 s
``make pnr-lvf_ibuf``           43 s     575 s
``make pnr-lvf_ftq_8``          26 s     459 s
``make pnr-lvf_uop_cache``      20 s     405 s
``make pnr-lvf_tage_sc``        16 s     292 s
``make pnr-lvf_ftb``            7 s      157 s
``make pnr-lvf_commit``         7 s      103 s
``make pnr-lvf_ittage``         2 s      101 s
``make pnr-lvf_regs``           6 s      90 s
==============================  =======  ==========

The gate-level runs of the whole block's synthesized netlist simulated for
19 s (``top_straight``) and 6 s (reset from X).

TAGE-SC and the micro-op cache place register file macros
(``fakeregfile_128x64``, ``fakeregfile_32x46``), which have over 200 signal
pins on one vertical edge. The larger one has M4 supply straps 24 nm behind
its pins. Where the channel beside the pins was busy, the router landed the
via up from a pin at the pin's centre, off the M5 tracks, and its M4 landing
came 13 nm from a strap. Every such via is a fixed spacing violation, and
with an 8 um channel alone TAGE-SC still had 2,250 of them after five router
iterations. For these two units and the IFU, which holds the micro-op
cache, ``syn/layout/macro_pin_access.tcl`` runs after the macro snap and blocks M5 over a 72 nm strip along each pin edge,
so every pin is led out on M4 to a track beside the macro, and the macros
get an 8 um halo on the pin side for these wires. Without them the IFU's
router left 31 violations over the micro-op cache's data macros. The
micro-op cache and the IFU also repair hold with 10 ps to spare
(``HOLD_SLACK_MARGIN``), because hold is repaired on estimated wires and a
fill register's path to a data register file's write pin, which needs 50 ps
of hold, came out 0.2 ps short at BC after routing.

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

Each row comes from ``make pnr-UNIT`` on this commit's RTL, layout settings
and the port delays that ``make layout-sdc`` generated from it, with slacks
in picoseconds. Free registers start from any value in the proof, which is
one way (replace) where synthesis merged registers.

====================  =======  ======  ===========  ==========  =====  =======  ===============
Unit                  Cells    Macros  Setup WC/BC  Hold WC/BC  DRC    Routed   Equivalence
====================  =======  ======  ===========  ==========  =====  =======  ===============
lvf_bpu_core          202,482  0       294 / 411    17 / 6      0      all      replace
lvf_fetch_mem         152,653  40      37 / 303     18 / 13     0      all      replace
lvf_ifu               147,622  46      92 / 200     30 / 12     0      all      replace
lvf_ibuf              90,032   0       205 / 480    57 / 16     0      all      equivalent
lvf_uop_cache         75,703   46      38 / 90      17 / 6      0      all      replace
lvf_tage_sc           66,611   16      307 / 429    32 / 16     0      all      replace
lvf_ftq_8             55,459   0       83 / 251     48 / 19     0      all      replace
lvf_ftb               23,572   24      224 / 393    45 / 10     0      all      equivalent [1]_
lvf_commit            14,209   0       521 / 645    46 / 22     0      all      replace
lvf_regs              9,823    0       90 / 337     26 / 14     0      all      replace
lvf_ittage            6,179    6       908 / 1,005  25 / 7      0      all      replace
====================  =======  ======  ===========  ==========  =====  =======  ===============

.. [1] With the pulse rule off, because a bit of ``s1_entry`` can pulse
   between edges.

Every unit passes every check. The gate-level checks pass on this commit's
synthesized block (``make pnr-gates-test``, ``make pnr-gates-reset``).

Known issues
------------

1. The full-size FTQ's back-end redirect path is timed only in synthesis.
2. ``make synth-kept`` misses by 147 ps on paths that the flat block meets
   (Synthesis guide, Known issues), so the port delays of the BPU core and
   the FTQ are pessimistic, and the 100 ps wire margin is a chosen value.
3. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.
4. ``compare_port_delays.py`` fails on ``lvf_ftq``'s file, because
   ``ifu.flush`` ends two feed-throughs and is cut for each, which leaves
   ``ifu.wb_valid`` to ``ifu.flush`` 130 ps where the rule gives 100 ps. The
   delay is tighter than the rule, not looser.
5. The minimum delays of internal ports come from the kept synthesis, timed
   with an ideal clock, so skew between a unit's clock tree and its peers'
   is covered only by the 20 ps hold margin.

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
this commit was laid out with two threads (``NUM_CORES=2``), two or three at
a time beside simulations, with the load average between 4 and 16. From the
first start to the last proof the eleven runs took 35 minutes.

==============================  =======  ==========
Target                          Synth.   Layout
==============================  =======  ==========
``make pnr-lvf_ifu``            102 s    943 s
``make pnr-lvf_bpu_core``       58 s     584 s
``make pnr-lvf_fetch_mem``      24 s     405 s
``make pnr-lvf_ftq_8``          16 s     351 s
``make pnr-lvf_uop_cache``      10 s     256 s
``make pnr-lvf_ibuf``           10 s     213 s
``make pnr-lvf_tage_sc``        12 s     156 s
``make pnr-lvf_ittage``         1 s      113 s
``make pnr-lvf_ftb``            4 s      90 s
``make pnr-lvf_commit``         1 s      61 s
``make pnr-lvf_regs``           1 s      60 s
==============================  =======  ==========

Each proof of both pieces took under six minutes. The gate-level runs of
the whole block's synthesized netlist simulated for 16 s (``top_straight``)
and 4 s (reset from X).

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

Each row comes from ``make pnr-UNIT`` on this commit's RTL with the port
delays that ``make layout-sdc`` generated from it, with slacks in
picoseconds. Free registers start from any value in the proof, which is one
way (replace) where synthesis merged registers.

====================  =======  ======  ===========  ==========  =====  =======  ===============
Unit                  Cells    Macros  Setup WC/BC  Hold WC/BC  DRC    Routed   Equivalence
====================  =======  ======  ===========  ==========  =====  =======  ===============
lvf_bpu_core          200,196  0       624 / 745    18 / 15     0      all      replace
lvf_fetch_mem         153,882  40      -95 / 160    20 / 10     0      all      replace
lvf_ifu               148,016  46      -145 / -72   36 / 5      31     all      not counted [1]_
lvf_ibuf              89,366   0       269 / 555    38 / 10     0      all      equivalent
lvf_uop_cache         71,435   46      104 / 159    23 / 11     0      all      replace
lvf_tage_sc           66,472   16      455 / 599    64 / 21     0      all      replace
lvf_ftq_8             55,400   0       57 / 201     48 / 17     0      all      replace
lvf_ftb               23,429   24      518 / 689    66 / 7      0      all      equivalent [2]_
lvf_commit            14,122   0       201 / 323    49 / 15     0      all      replace
lvf_regs              9,815    0       332 / 584    33 / 22     0      all      replace
lvf_ittage            6,069    6       879 / 972    46 / 29     0      all      replace
====================  =======  ======  ===========  ==========  =====  =======  ===============

.. [1] The router left DRC violations, so extraction refused the layout and
   the slacks come from estimated parasitics. Both pieces of the proof pass
   on the netlist written after routing, but a layout that did not finish
   counts as not proved.
.. [2] With the pulse rule off, because a bit of ``s1_entry`` can pulse
   between edges.

The gate-level checks pass on this commit's synthesized block
(``make pnr-gates-test``, ``make pnr-gates-reset``).

Known issues
------------

1. Nine of the eleven layouts pass every check. ``lvf_fetch_mem`` and the
   IFU miss on one chain of paths without a register, the fetch request's
   ready. It runs from the memory side's ``ifu.kill_ptr`` input to its
   ``ifu.req_ready`` output (-95 ps at WC), and in the IFU from
   ``mem.req_ready`` to ``ftq.req_ready`` (-145 ps at WC, -72 ps at BC).
   In ``make synth-kept`` both paths have 71 ps of slack, less than one
   wire margin, so the generated port delays leave each unit less time
   than the path takes after layout. Registering the ready is an RTL change
   of the request path.
2. The IFU holds the micro-op cache and its 46 register file macros. Every
   net is routed, and the router left 31 DRC violations on M5 and its vias,
   most of them over one data macro of the micro-op cache. The router's own
   report says a further pass could close them, which was not tried. The
   IFU's own logic could be laid out without the micro-op cache, which
   ``lvf_uop_cache`` covers as a unit of its own, but that needs a layout
   top with the cache's ports at its edge, which is an RTL change.
3. The full-size FTQ's back-end redirect path is timed only in synthesis.
4. ``make synth-kept`` misses by 532 ps on paths that the flat block meets
   (Synthesis guide, Known issues), so the port delays are pessimistic for
   the BPU parts and the IFU, and the 100 ps wire margin is a chosen value.
5. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.
6. ``compare_port_delays.py`` fails on ``lvf_ftq``'s file, because
   ``ifu.flush`` ends two feed-throughs and is cut for each, which leaves
   ``ifu.wb_valid`` to ``ifu.flush`` 130 ps where the rule gives 100 ps. The
   delay is tighter than the rule, not looser.
7. The rows of Results were laid out with minimum delays from the SS timing
   of ``make synth-kept`` alone. ``make layout-sdc`` now takes each minimum
   from SS and FF (Settings), but the units have not been laid out again with
   these constraints, so hold at BC on their internal ports is not signed off
   in these rows.

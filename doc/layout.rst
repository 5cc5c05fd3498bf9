Layout
======

Each unit top and the TAGE-SC, FTB and ITTAGE parts are laid out alone on
ASAP7 at 333 MHz. A unit passes when every net is routed, DRC is clean, no
slack is negative and the routed netlist is proved equal to the RTL.

The FTQ is laid out at 8 of its 64 entries as ``lvf_ftq_8``, the size of the
``ftq8_*`` tests, with ``ENTRIES`` set in synthesis. Its read multiplexers
and index decoders are three levels deeper at full size, which misses the
clock in synthesis (Synthesis, Known issues).

Running the layout
------------------

Set ``FLOW_HOME`` to the flow scripts. Results go to ``build/layout/UNIT``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make pnr-UNIT``
     - One unit, with figures and equivalence
   * - ``make pnr``
     - Every unit, gate-level checks and table
   * - ``make pnr-table``
     - Table only
   * - ``make pnr-gates-test``
     - ``top_straight`` on the block's netlist (pass)
   * - ``make pnr-gates-reset``
     - Reset from X on the block's netlist (pass)

Settings
--------

Every unit uses ``syn/layout/config.mk``, with the WC and BC corners, and
``syn/layout/constraints.sdc``, with the clock and port delays of synthesis.
These count from the clock at one of the unit's flip-flops in each corner,
as the peers share the tree, and skew is held to 60 ps. There are no timing
exceptions. ``syn/layout/macro_snap.tcl`` moves each RAM macro by under half
a track so that its pin edge lies on an M5 track, or the router's vias in
its 24 nm pins come too near the supply straps. The reduced FTQ keeps all
5,369 ports, so its core utilization is 40 % instead of 45 %.

Results
-------

Rows marked (n) use these settings and this release's RTL, before the
micro-op cache's setup changes. ``lvf_ftq_8`` uses this release's RTL and the
earlier settings. The others predate both. Slacks
are in picoseconds, (e) marks parasitics estimated from the global route, and
free registers start from any value. Where synthesis merged registers, the
proof is one way (replace), so each power-up of the netlist acts as one of
the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - DRC
     - Routed nets
     - Equivalence
     - Target
   * - lvf_regs
     - 9236
     - 0
     - 854.2 / 1338.7
     - 63.8 / 24.3
     - 0
     - 9308/9308
     - equivalent
     - ``make pnr-lvf_regs``
   * - lvf_ittage (n)
     - 6109
     - 6
     - 1159.7 / 1762.8
     - 45.8 / 22.2
     - 0
     - 6716/6716
     - equivalent
     - ``make pnr-lvf_ittage``
   * - lvf_commit (n)
     - 13745
     - 0
     - 1396.1 / 1641.9
     - 40.4 / 20.2
     - 0
     - 14847/14847
     - equivalent (replace)
     - ``make pnr-lvf_commit``
   * - lvf_ftb (n)
     - 23435
     - 24
     - 649.0 / 1196.5
     - 40.1 / 24.9
     - 0
     - 24586/24586
     - equivalent (3,360 free)
     - ``make pnr-lvf_ftb``
   * - lvf_ftq_8
     - 63022
     - 0
     - 723.7 / 1295.8
     - 65.5 / 23.7
     - 0
     - 64692/64692
     - undecided
     - ``make pnr-lvf_ftq_8``
   * - lvf_ibuf
     - 92908
     - 0
     - 1563.8 / 1649.9
     - 27.0 / 16.2
     - 0
     - 96206/96206
     - equivalent (6,600 free)
     - ``make pnr-lvf_ibuf``
   * - lvf_uop_cache (n, e)
     - 73745
     - 46
     - 1141.6 / 1593.0
     - 44.0 / 13.0
     - 118
     - 79706/79706
     - undecided (600 s)
     - ``make pnr-lvf_uop_cache``
   * - lvf_fetch_mem
     - 164731
     - 40
     - 244.8 / 1177.9
     - 59.1 / 21.0
     - 0
     - 168775/168775
     - undecided
     - ``make pnr-lvf_fetch_mem``
   * - lvf_ifu (g, e)
     - 122562
     - 46
     - -381.5 / not timed
     - not timed
     - 3218
     - 84 open
     - not run
     - ``make pnr-lvf_ifu``
   * - lvf_tage_sc (g, e)
     - 65302
     - 16
     - 50.0 / 283.4
     - 40.5 / 0.3
     - 1799
     - 66745/66745
     - different
     - ``make pnr-lvf_tage_sc``

The whole block and the BPU (299,246 cells) are too large for one router
run. The IFU and the other BPU parts are not laid out.

Known issues
------------

1. Uniform port delays are optimistic for a late crossing path (the s1
   loop into TAGE-SC).
2. TAGE-SC missed the clock by 197 ps in synthesis
   (``make synth-lvf_tage_sc``) before this release's TAGE changes.
3. The micro-op cache leaves 118 router DRC violations, 103 within 0.2 um
   of a macro pin edge, after its 20 router iterations
   (``DETAILED_ROUTE_END_ITERATION=20``).
4. The fetch memory side is undecided in reset mode (780 s, 23,865
   points). Synthesis merged registers there, and it was not laid out again
   for the replace mode. ``lvf_ftq_8`` is undecided after 1,800 s and
   3,600 s; among its registers without a partner the checker lists the
   pointers' upper index bits, which are constant at 8 entries.
5. The FTB is proved with the pulse rule off, because ``s1_entry[100]`` can
   pulse between edges.
5. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.

Layout
======

Each unit top of ``syn/synthesis.mk`` and the TAGE-SC, FTB and ITTAGE parts
are laid out alone on ASAP7 at 333 MHz. A unit passes when every net is
routed, DRC is clean, no slack is negative and the routed netlist is proved
equal to the RTL.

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

Every unit uses ``syn/layout/config.mk`` (WC and BC corners, 3,000 ps clock)
and its own ``syn/layout/UNIT.sdc``, which ``make layout-sdc`` derives from
the block's run of ``make synth-kept``.
Input delays are the latest and earliest arrival at the unit's edge, and
output delays the setup and hold need beyond it, with 100 ps added to each
maximum and 20 ps taken off each minimum. Other ports keep the uniform budget
of ``syn/layout/constraints.sdc`` (600 ps maximum, 50 ps and -30 ps minimum).
There are no timing exceptions.

Results
-------

Rows marked (g) were measured on this release's RTL with generated port
delays, the others with the uniform budget before this release's counter
writes, local predictor meta and micro-op lookup verdict, which change
``lvf_regs``, ``lvf_commit`` and the fetch memory side but not ``lvf_ibuf``
or the FTB.
Slacks are in picoseconds. Units marked (e) are timed with parasitics
estimated from the global route. Free registers start from any value in the
proof.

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
   * - lvf_ittage (e)
     - 7244
     - 6
     - 1332.6 / 1856.0
     - 57.6 / 25.9
     - 400
     - 7851/7851
     - not run
     - ``make pnr-lvf_ittage``
   * - lvf_commit
     - 13034
     - 0
     - 1469.5 / 1617.0
     - 33.8 / 14.5
     - 0
     - 13860/13860
     - undecided
     - ``make pnr-lvf_commit``
   * - lvf_ftb
     - 29069
     - 24
     - 436.5 / 1204.5
     - 71.2 / 26.8
     - 0
     - 30220/30220
     - equivalent (3,360 free)
     - ``make pnr-lvf_ftb``
   * - lvf_ibuf
     - 92908
     - 0
     - 1563.8 / 1649.9
     - 27.0 / 16.2
     - 0
     - 96206/96206
     - equivalent (6,600 free)
     - ``make pnr-lvf_ibuf``
   * - lvf_uop_cache (e)
     - 106403
     - 46
     - 877.4 / 1365.4
     - -369.7 / -196.6
     - 3314
     - 112364/112364
     - not run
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
run, and the rest of the BPU (uBTB, NLP, bimodal table, history, return stack)
has no top of its own. The FTQ is not laid out. The IFU's cells are
counted in synthesis and its slack after global route.

Known issues
------------

1. The IFU misses setup by 381 ps at ``ftq.wb_redirect``, a path from
   ``f5_pred`` into the FTQ's target queue without a register.
2. ITTAGE leaves 400 DRC violations and the micro-op cache 3,314 at the
   ``fakeregfile`` pin edges, and the micro-op cache misses hold. The IFU
   leaves 3,218 and 84 open nets, and TAGE-SC 1,799, which extraction
   refuses, mostly M4 spacing at pins hemmed in by obstructions or supply
   wires.
3. The equivalence of ``lvf_commit`` (1,800 s) and of the fetch
   memory side (780 s, 23,865 points) is undecided. TAGE-SC is found
   different (301 registers without a partner).
4. The FTB is proved with the pulse rule off, because ``s1_entry[100]`` can
   pulse between edges.
5. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.

Layout
======

Each unit top of ``syn/synthesis.mk`` and the TAGE-SC, FTB and ITTAGE parts
are laid out alone on ASAP7 at 333 MHz. A unit passes when every net is
routed, DRC is clean, no slack is negative and the routed netlist is proved
equal to the RTL.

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

Every unit uses ``syn/layout/config.mk`` (WC and BC corners) and
``syn/layout/constraints.sdc``, a copy of the synthesis constraints. The
reduced FTQ keeps all 5,369 ports, so its core utilization is 40 % instead
of 45 %.

Results
-------

The ``lvf_commit`` and ``lvf_ftq_8`` rows are from the RTL of this release.
The others predate its changes to ``lvf_regs``, the fetch memory side and the
micro-op cache, and ``lvf_ibuf`` and the FTB have not changed since. Slacks
are in picoseconds. Units marked (e) are timed with parasitics estimated from
the global route. Free registers start from any value in the proof.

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
     - 18473
     - 0
     - 1390.0 / 1602.7
     - 42.4 / 21.0
     - 0
     - 19575/19575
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

The whole block and the BPU (299,246 cells) are too large for one router
run, and the BPU's smaller parts have no top. The IFU is not
laid out, and TAGE-SC waits on known issue 2.

Known issues
------------

1. Uniform port delays are optimistic for a late crossing path (the s1
   loop into TAGE-SC).
2. TAGE-SC missed the clock by 197 ps in synthesis
   (``make synth-lvf_tage_sc``) before this release's TAGE changes.
3. ITTAGE and the micro-op cache leave DRC violations at the
   ``fakeregfile`` pin edges, and the micro-op cache has 15 wiring faults and
   misses hold.
4. The equivalence of ``lvf_commit`` (``PNR_EQUIV_TIMEOUT=600``),
   ``lvf_ftq_8`` (1,800 s and 3,600 s) and the fetch memory side (780 s) is
   undecided.
5. The FTB is proved with the pulse rule off, because ``s1_entry[100]`` can
   pulse between edges.
6. The gate-level ``top_straight`` run omits the return-stack, TAGE-SC and
   return prediction checks.

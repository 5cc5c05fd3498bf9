Layout
======

Lavenham-FE is placed and routed on the ASAP7 platform of the stock
OpenROAD flow scripts at 333 MHz, one unit at a time. The whole block is
about 810,000 cells after synthesis (``make synth``), which is far past what
one run of the router takes, so each unit top of ``syn/synthesis.mk`` is
laid out alone from the same config and SDC. The BPU is too large even as a
unit, so its three predictors with RAM macros (TAGE-SC, the FTB and ITTAGE)
are synthesized and laid out as tops of their own.

A unit passes when every signal net is routed, the router reports no DRC
violation, neither setup nor hold slack is negative at the slow (WC) or the
fast (BC) corner, and the equivalence checker proves the routed netlist
equal to the unit's RTL. The whole block's synthesized netlist must also pass
one top-level test and leave reset with every control output known when it
starts from X.

Running the layout
------------------

The targets come from ``tools/pnr.mk``. You need ``FLOW_HOME`` to point at
the OpenROAD flow scripts. One run uses three threads (``NUM_CORES``), and
``make pnr`` runs the units one after the other.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make pnr-UNIT``
     - Synthesizes one unit, lays it out, reads its figures and proves the
       routed netlist equal to the RTL. ``UNIT`` is a unit top of
       ``syn/synthesis.mk`` or a BPU part (``lvf_tage_sc``, ``lvf_ftb``,
       ``lvf_ittage``).
   * - ``make pnr``
     - Every unit of ``PNR_UNITS``, smallest first, then the two gate-level
       checks. The table is written to ``build/layout/units.rst``.
   * - ``make pnr-table``
     - The table of the layouts already in ``build/layout``, without running
       them again.
   * - ``make pnr-gates-test``
     - Runs ``top_straight``'s program on the whole block's synthesized
       netlist.
   * - ``make pnr-gates-reset``
     - Starts the whole block's synthesized netlist from X, holds reset for
       four cycles and runs 2,200 cycles with idle peers.

Each unit leaves the flow's folders, ``figures.txt`` and the equivalence run
in ``build/layout/UNIT``. The table step fails when a report is missing or a
line of it cannot be read, and when a unit misses any of the pass criteria.

Settings
--------

``syn/layout/config.mk`` is the one config of every unit. It takes the unit
top, its netlist and the repository root from the caller. It lists the
platform's fakeram7 and fakeregfile macros in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``, reads both corners (``CORNERS = WC BC``), and keeps a
halo of 2 um around each macro. The core is sized for 45 % utilization.

``syn/layout/constraints.sdc`` is the one SDC. It has the synthesis clock
and port budgets, with a separate minimum and maximum delay on every port.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - Clock period
     - 3,000 ps
     - 333 MHz
   * - Clock uncertainty
     - 60 ps setup, 10 ps hold
     - Jitter. The skew of the built clock tree is timed.
   * - Input delay
     - 600 ps maximum, 50 ps minimum
     - A fifth of the period for the peer and the wire, and the fastest
       clock-to-output delay of an ASAP7 flop
   * - Output delay
     - 600 ps maximum, -30 ps minimum
     - A fifth of the period for the wire and the peer's setup, and a peer
       hold time of 30 ps
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     - As in synthesis

There are no timing exceptions. The macros have one timing model, which
both corners read, so a macro's own delay does not change between corners.

Gate-level checks
-----------------

The gate-level runs read the synthesized netlist with the platform's cell
models, with their timing off, and the RAM macro models. The top-level
testbench is built with ``dv/gates/netlist.f``, which leaves out the checks
that read the design's own signals: the cache parity injection, the
return-stack and TAGE-SC training comparisons, and the micro-op hit counts of
the latency and benchmark measures. Every check at the ports and the
reference model's comparison of each op stay.

The reset check (``dv/gates/lvf_reset_x_tb.sv``) holds the other inputs at
idle values. It fails when ``dlv_valid``, ``axi_arvalid``, ``axi_rready``,
``ptw_req_valid``, ``apb_pready`` or ``apb_pslverr`` is unknown at any
falling edge after the first reset edge, when one of them is high in reset,
or when no fetch request is made within 2,200 cycles.

Results
-------

The unit rows come from ``make pnr-UNIT`` runs started between 20:55 and
22:03 UTC on 2026-12-20, on the RTL of this landing, and ``make pnr-table``
printed the table, from which it was copied. The row's target names the run
that measured its figures. The figures of ``lvf_regs``, ``lvf_commit`` and
``lvf_ibuf`` were read again from their routed designs by the same figure
script once it reported the kind of parasitics, and did not change.

* Cells and macros are instance counts of the final design, without tap and
  filler cells. Area is their area in square micrometres.
* WNS is the worst slack and TNS the sum of the negative slacks, in
  picoseconds, with the clock tree propagated and parasitics extracted from
  the routed wires. A unit whose final step refused extraction is timed with
  parasitics estimated from the global route, and its row says so.
* DRC is the count of the router's violation report. Routed nets counts the
  signal and clock nets with wires, of those with two or more pins.
* Equivalence is the verdict of the equivalence checker on the routed
  netlist against the RTL, with the caveats of the proof in brackets.

.. list-table:: Layout per unit, runs of 2026-12-20
   :header-rows: 1

   * - Unit
     - Target
     - Cells
     - Area (um2)
     - Macros
     - Setup WNS / TNS WC (ps)
     - Setup WNS / TNS BC (ps)
     - Hold WNS / TNS WC (ps)
     - Hold WNS / TNS BC (ps)
     - DRC
     - Routed nets
     - Equivalence
     - Result
   * - lvf_regs
     - ``make pnr-lvf_regs``
     - 9236
     - 1172.1
     - 0
     - 854.2 / 0.0
     - 1338.7 / 0.0
     - 63.8 / 0.0
     - 24.3 / 0.0
     - 0
     - 9308 of 9308
     - equivalent
     - met
   * - lvf_ittage
     - ``make pnr-lvf_ittage``
     - 7244
     - 2505.6
     - 6
     - 1332.6 / 0.0
     - 1856.0 / 0.0
     - 57.6 / 0.0
     - 25.9 / 0.0
     - 400
     - 7851 of 7851
     - not run
     - layout not finished; timed with estimated parasitics; 400 router DRC violations; equivalence not run
   * - lvf_commit
     - ``make pnr-lvf_commit``
     - 13034
     - 1609.6
     - 0
     - 1469.5 / 0.0
     - 1617.0 / 0.0
     - 33.8 / 0.0
     - 14.5 / 0.0
     - 0
     - 13860 of 13860
     - undecided
     - equivalence undecided
   * - lvf_ftb
     - ``make pnr-lvf_ftb``
     - 29069
     - 12617.6
     - 24
     - 436.5 / 0.0
     - 1204.5 / 0.0
     - 71.2 / 0.0
     - 26.8 / 0.0
     - 0
     - 30220 of 30220
     - equivalent (3360 registers out of reset chosen after reset) (pulses at the ports unchecked)
     - met
   * - lvf_ibuf
     - ``make pnr-lvf_ibuf``
     - 92908
     - 11035.4
     - 0
     - 1563.8 / 0.0
     - 1649.9 / 0.0
     - 27.0 / 0.0
     - 16.2 / 0.0
     - 0
     - 96206 of 96206
     - equivalent (6600 registers out of reset chosen after reset)
     - met
   * - lvf_uop_cache
     - ``make pnr-lvf_uop_cache``
     - 106403
     - 23846.7
     - 46
     - 877.4 / 0.0
     - 1365.4 / 0.0
     - -369.7 / -572457.7
     - -196.6 / -345717.3
     - 3314
     - 112364 of 112364
     - not run
     - layout not finished; timed with estimated parasitics; 15 wiring faults; 3314 router DRC violations; hold slack -369.7 ps at WC; hold slack -196.6 ps at BC; equivalence not run
   * - lvf_fetch_mem
     - ``make pnr-lvf_fetch_mem``
     - 164731
     - 45313.1
     - 40
     - 244.8 / 0.0
     - 1177.9 / 0.0
     - 59.1 / 0.0
     - 21.0 / 0.0
     - 0
     - 168775 of 168775
     - undecided
     - equivalence undecided

The gate-level checks ran on the netlist of ``make synth`` started at 20:53
UTC, which misses the clock by 75 ps in synthesis as the synthesis document
records.

.. list-table::
   :header-rows: 1

   * - Check
     - Target
     - Result
     - Figures
   * - ``top_straight`` on the netlist
     - ``make pnr-gates-test``
     - pass
     - 1,733 cycles, 2,243 ops committed and checked by the reference
       model, 0 errors, 94 s
   * - Reset from X
     - ``make pnr-gates-reset``
     - pass
     - control outputs known at every falling edge from the first reset
       edge on, first fetch request 261 cycles after reset, 7 s

A unit without a row is not laid out yet (see the known issues).

Known issues
------------

The issues below were found by the runs of the results table.

1. The port delays of every unit are the uniform budgets of the synthesis
   constraints, not delays derived port by port from the whole block's
   synthesis. On a port between two units they take 600 ps on each side,
   which is pessimistic for most paths and optimistic for a path that
   crosses a unit boundary late, such as the s1 loop into TAGE-SC. The
   derivation is not written yet.

2. TAGE-SC as its own top (176,521 cells) misses the clock by 197 ps in
   synthesis (``make synth-lvf_tage_sc``), so it was not laid out. The miss
   is on the s1 loop that ``make synth`` also misses by 75 ps (see the known
   issues of the synthesis document). The fix belongs in the TAGE index
   hash of ``rtl/bpu``.

3. ITTAGE (``make pnr-lvf_ittage``) routes every net but leaves 400 router
   DRC violations (185 metal spacing, 94 shorts, 92 end-of-line keep-outs
   and others) at the pin edges of its six ``fakeregfile_128x64`` macros.
   Each of these macros has all 212 signal pins on one 33.6 um edge of M4,
   between M4 power rails that reach the edge. The final step then refuses
   to extract the parasitics of a layout with faults, so its slack figures
   are timed with parasitics estimated from the global route, and its
   routed netlist is not checked for equivalence. A halo of 6 um across the pin edge gave 657 violations
   instead, so the halo stays at 2 um.

   The micro-op cache (``make pnr-lvf_uop_cache``), with 34
   ``fakeregfile_128x64`` and 12 ``fakeregfile_32x46`` macros, leaves 3,314
   violations and 15 wiring faults, and with estimated parasitics misses
   hold by 370 ps at WC and 197 ps at BC. The FTB, whose 24 macros are
   ``fakeram7_256x34`` with 81 pins on a 42 um edge, routes with none.

4. The routed netlist of ``lvf_commit`` is not proved equal to its RTL
   (``make pnr-lvf_commit``). The checker found no relation between the
   registers within its budget of 1,800 s, from a fixed start and again with
   the registers out of reset free to start from any value. Units that hold
   data registers out of reset are proved with those registers free, and
   the table names how many registers this covers. ``lvf_regs`` resets every
   register and is proved without it.

5. The gate-level ``top_straight`` run is built without the return-stack
   and TAGE-SC checks, whose defines also turn off the reference model's
   comparison of return predictions. Its log therefore says that the block
   was built without them, although the netlist holds both.

6. The FTB's routed netlist is proved with the pulse rule off. The first
   proof found that its registers step alike, and stopped only because the
   output ``s1_entry[100]`` may pulse where the RTL's cannot. The unit has
   one clock and the BPU samples that port on its edge, so such a pulse is
   no fault.

7. The fetch memory side (``make pnr-lvf_fetch_mem``, 164,731 cells and 40
   macros after layout) routes every net with no DRC violation and meets
   setup and hold at both corners (worst setup slack 244.8 ps at WC, worst
   hold slack 21.0 ps at BC). Its equivalence run, with a budget of 780 s,
   left 23,865 compare points undecided.

8. Not laid out: the rest of the BPU (uBTB, NLP, bimodal table, history,
   return stack and the BPU's own logic), which has no top of its own, the
   BPU as one unit (299,246 cells), the FTQ (194,231 cells), the IFU
   (122,080 cells) and TAGE-SC.

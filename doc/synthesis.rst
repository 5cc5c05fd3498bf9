Synthesis
=========

Lavenham-FE is synthesized for the ASAP7 reference flow at 333 MHz. Synthesis
maps the RTL onto the RVT standard cells at the slow corner (SS, 0.63 V,
100 C) and times the netlist against ``syn/constraints.sdc``. The RAM wrappers
place the platform's fakeram7 and fakeregfile macros, which synthesis reads as
black boxes with timing. Note that the platform has one timing model for each
macro, at typical conditions, so the macros are not timed at the slow corner.
The same settings and
constraints serve the whole block and each unit, so you can see early whether
a unit meets the clock before the block is put together.

Synthesis reads the design as the shipped file lists give it. The bound
checkers in ``rtl/chk`` and the simulation models in ``rtl/macros`` are not
read. Registers keep the polarity of the RTL, so that an equivalence check can
pair them. A memory (an unpacked array that is written by index and never
reset as a whole) is built of flops if it holds up to 4,096 bits, which is the
limit of the layout flow as well. A larger one must sit behind a RAM wrapper.
The cells that the platform keeps out of designs (``*x1p*``, ``*xp*``,
``SDF*`` and ``ICG*``) are not used. Synthesis honours the ``keep`` and
``dont_touch`` attributes of the RTL. The FTB uses them to give each of its
ways an address mux of its own, as the Timing section of the branch
prediction unit's document describes.

Running synthesis
-----------------

The targets come from ``tools/synth.mk``, which the Makefile includes. Each
run leaves its netlist, reports and log in ``build/syn/TOP`` and prints the
results table for its top. A target fails when synthesis fails, when a report cannot be read
in full, or when the worst setup slack is negative.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes the whole block, ``lvf_top``, at full size from
       ``rtl/lvf_top.f``.
   * - ``make synth-TOP``
     - Synthesizes one unit top: ``lvf_bpu``, ``lvf_ftq``, ``lvf_commit``,
       ``lvf_regs``, ``lvf_fetch_mem``, ``lvf_ifu`` or ``lvf_ibuf``.
   * - ``make -j4 synth-units``
     - Synthesizes every unit top, four at a time, and writes the table of
       them all to ``build/syn/units.rst``.
   * - ``make synth-table``
     - Writes the table of the runs already in ``build/syn`` to
       ``build/syn/results.rst``, without running synthesis again.

The flow needs ``FLOW_HOME`` to point at the OpenROAD flow scripts, whose
ASAP7 platform holds the libraries. The settings that do not depend on the
tool, such as the file list of each top, the libraries, the macros and the
flop-array limit, are in ``syn/synthesis.mk``. ``SYN_THREADS`` (2) sets the
threads of one run and ``SYN_TIMEOUT`` (1,800 s) its time limit. With three
threads (``SYN_THREADS=3``) on a busy machine, ``make synth-lvf_bpu`` took
54 s and ``make synth`` 461 s. The other units take up to about a minute.

Unit tops
~~~~~~~~~

A unit top has SystemVerilog interface ports. Synthesis takes such a top as
it is, with no wrapper: each member of the interface's modport becomes a port
of its own, named ``interface.member`` (for example ``ifu.enq_mask``). Each
unit reads ``rtl/common/common.f`` and its own list. The FTQ and the commit
unit also read the BPU list for the predictor package.

Constraints
-----------

One clock, ``clk``, has a period of 3,000 ps. Every other port has a minimum
and a maximum delay against it. The numbers are in picoseconds, the unit of
the ASAP7 libraries.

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
     - Jitter and the skew that the clock tree leaves
   * - Input delay, maximum
     - 600 ps
     - A fifth of the period for the peer's clock-to-output delay and the
       wire
   * - Input delay, minimum
     - 50 ps
     - The fastest clock-to-output delay of a peer flop
   * - Output delay, maximum
     - 600 ps
     - A fifth of the period for the wire and the peer's setup time
   * - Output delay, minimum
     - -30 ps
     - A peer hold time of 30 ps, with no credit for the wire
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
     - A small buffer drives each input
   * - Output load
     - 4 fF
     - About four buffer inputs

There are no timing exceptions. An exception may be added only with a written
reason beside it in the constraints file.

Note that a unit top gets the same port budgets as the block. A path that
leaves one unit and enters another without a register therefore has 1,200 ps
of the period taken away in the unit runs, and is timed correctly only in the
run of the whole block.

Results
-------

The table lists the results per top, and each row names the target that
produced it. The rows of ``lvf_top``, ``lvf_bpu``, ``lvf_ftq`` and
``lvf_commit`` come from ``make synth`` and ``make synth-TOP`` started
between 20:36 and 20:48 UTC on the RTL of this landing. The other unit rows,
and the rows of ``lvf_ifu`` among the worst paths, come from ``make -j4
synth-units`` started at 18:56 UTC, on RTL that differs from this landing
only in files those units do not read. ``make synth-table`` printed these
tables, from which they were copied.

* Cells, flops and macros are instance counts. Area is the cell and macro area
  in square micrometres.
* Slack is the worst setup slack of the netlist at the slow corner, timed with
  an ideal clock and wire loads by fan-out, before layout buffers and repairs
  it. A top meets the clock when this slack is zero or more.
* Estimate is the worst slack that synthesis predicts after layout, with
  estimated wires, clock tree and port buffers. It is given for comparison
  and does not decide whether a top meets the clock.
* Synthesis trades spare time for area, so the slack of a top that meets the
  clock is usually small and says little about how much faster it could run.

.. list-table:: Synthesis at the slow corner, runs of 2026-12-20
   :header-rows: 1

   * - Top
     - Target
     - Timing
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Slack (ps)
     - Estimate (ps)
     - Worst path
     - Measured (UTC)
   * - lvf_top
     - ``make synth``
     - missed
     - 692898
     - 129939
     - 142
     - 147343.3
     - -135
     - 11
     - ``u_bpu.s3_ftb_entry_q[64]/CLK`` to ``u_ifu.f5_chk[143]/D``
     - 2026-12-20T20:36:50Z (461 s)
   * - lvf_bpu
     - ``make synth-lvf_bpu``
     - met
     - 176329
     - 37481
     - 46
     - 39683.5
     - 42
     - 5
     - ``ftq.restart[236]`` to ``u_ras.state_q[8]/D``
     - 2026-12-20T20:46:15Z (54 s)
   * - lvf_ftq
     - ``make synth-lvf_ftq``
     - missed
     - 193428
     - 38562
     - 10
     - 29276.5
     - -26
     - 32
     - ``be_redirect[1211]`` to ``u_redirect.restart_data[56]/D``
     - 2026-12-20T20:47:10Z (56 s)
   * - lvf_commit
     - ``make synth-lvf_commit``
     - met
     - 8718
     - 2432
     - 0
     - 1257.8
     - 703
     - 741
     - ``head_q[55]/CLK`` to ``decoded_q[3]/D``
     - 2026-12-20T20:48:07Z (1 s)
   * - lvf_regs
     - ``make synth-lvf_regs``
     - met
     - 8810
     - 1710
     - 0
     - 1121.2
     - 319
     - 402
     - ``u_counters.count[1152]/CLK`` to ``u_counters.count[1213]/D``
     - 2026-12-20T18:56:20Z (2 s)
   * - lvf_fetch_mem
     - ``make synth-lvf_fetch_mem``
     - met
     - 117400
     - 20517
     - 40
     - 40358.8
     - 121
     - 25
     - ``f1_vaddr_q[13]/CLK`` to ``f2_tlb_q[54]/D``
     - 2026-12-20T18:56:22Z (35 s)
   * - lvf_ifu
     - ``make synth-lvf_ifu``
     - met
     - 122080
     - 19950
     - 46
     - 27212.5
     - 3
     - 49
     - ``f5_pred[19]/CLK`` to ``f5_target[533]/D``
     - 2026-12-20T18:56:23Z (66 s)
   * - lvf_ibuf
     - ``make synth-lvf_ibuf``
     - met
     - 70429
     - 11802
     - 0
     - 9290.5
     - 456
     - 94
     - ``rd_bank[2]/CLK`` to ``dlv_pc[76]/D``
     - 2026-12-20T18:56:57Z (15 s)
   * - lvf_uop_cache
     - ``make synth-lvf_uop_cache``
     - met
     - 59111
     - 14694
     - 46
     - 19151.0
     - 525
     - 452
     - ``w_set[3]/CLK`` to ``u1_spoiled/D``
     - 2026-12-20T18:57:12Z (12 s)

.. list-table:: Worst setup paths
   :header-rows: 1

   * - Slack (ps)
     - Top
     - Start
     - End
     - Endpoints
   * - -135
     - lvf_top
     - ``u_bpu.s3_ftb_entry_q[64]/CLK``
     - ``u_ifu.f5_chk[143]/D``
     - 73
   * - -76
     - lvf_top
     - ``u_ifu.u_uop_cache.u3_block[46]/CLK``
     - ``u_ifu.f5_target[599]/D``
     - 280
   * - -26
     - lvf_ftq
     - ``be_redirect[1211]``
     - ``u_redirect.restart_data[56]/D``
     - 13
   * - 3
     - lvf_ifu
     - ``f5_pred[19]/CLK``
     - ``f5_target[533]/D``
     - 360
   * - 17
     - lvf_top
     - ``u_bpu.s1_pc_q[8]/CLK``
     - ``u_bpu.u_ubtb.plru_q[19]/D``
     - 16
   * - 28
     - lvf_ifu
     - ``u_uop_cache.u3_block[48]/CLK``
     - ``f5_target[449]/D``
     - 48
   * - 42
     - lvf_bpu
     - ``ftq.restart[236]``
     - ``u_ras.state_q[8]/D``
     - 49
   * - 87
     - lvf_ftq
     - ``u_control.ifu_ptr_q[5]/CLK``
     - ``u_targets.entries[6230]/D``
     - 701
   * - 127
     - lvf_ftq
     - ``be_redirect[1219]``
     - ``u_targets.entries[7578]/D``
     - 245
   * - 136
     - lvf_top
     - ``u_bpu.train_q[208]/CLK``
     - ``u_bpu.u_ubtb.write_q[39]/D``
     - 2

Start and end points are registers unless they are named as ports. The
warnings of the run follow.

.. list-table:: Synthesis warnings
   :header-rows: 1

   * - Top
     - Code
     - Message
   * - lvf_top
     - FLOW-082
     - module lvf_top: copies under dont_touch share gates, as some of what they read is not copied: u_bpu.u_ftb.g_bank[0].g_way[1].sram_addr and 5 more
   * - lvf_bpu
     - FLOW-082
     - module lvf_bpu: copies under dont_touch share gates, as some of what they read is not copied: u_ftb.g_bank[0].g_way[1].sram_addr and 5 more

The s1 loop ends at the address pins of the FTB and TAGE macros. Each TAGE
bank is one 128 x 64 macro with its own copy of the last XOR of its read
address, as the Timing section of the branch prediction unit's document
describes. No TAGE address pin is among the thousand worst endpoints of
``make synth``, the last of which has 282 ps of slack.

Known issues
------------

The issues below were found by the runs of the results table, unless an
issue names another run.

1. ``make synth`` misses the clock by 135 ps on 73 endpoints, from the
   BPU's s3 FTB entry (``u_bpu.s3_ftb_entry_q``) through the FTQ to the
   IFU's ``f5_chk``, and by 76 ps inside the IFU, from the micro-op cache's
   ``u3_block`` to ``f5_target``. In a run of ``make synth`` on the RTL
   before the TAGE useful counters moved into RAM, the same endpoints had
   26 ps and 106 ps, and their own RTL has not changed since (see issue 2). Most of the first path's delay is in the FTQ
   and the IFU, in a select with a fan-out of 154 and a chain of AND gates
   behind it. The next worst path of the block, the uBTB replacement state
   from ``u_bpu.s1_pc_q``, has 17 ps.

2. The slack of a path can change by about 200 ps with edits elsewhere in the
   block, because synthesis trades the spare time of every path for area
   against its layout estimate, and not against the wire loads by fan-out
   that the Slack column uses. High fan-out nets on a path widen the
   difference. The path of the fetch memory from ``f2_vaddr_q`` to
   ``u_mshr`` ranged from -24 ps to 168 ps in runs of ``make synth`` whose
   RTL differed only in the FTQ and the BPU.

3. ``make synth-lvf_ftq`` misses the clock by 26 ps, from the back-end
   redirect port through the start PC read and the PC adder to the
   registered restart (``u_redirect.restart_data``). The unit run gives the
   port 600 ps of input delay. In the whole block the same endpoint has
   180 ps, from the IFU's ``f5_chk``.

4. Synthesis warns that the address muxes of the FTB ways share gates. They
   share the read of the head entry of their bank's write buffer, which
   synthesis does not copy. That input is not on the s1 loop, and each way's
   final mux stays its own, so the warning is expected.

5. In the whole block every macro of the units is kept (142). The FTQ
   predictor meta RAM holds the 32-bit TAGE meta and is 8 macros of 32 x 46,
   so ``make synth-lvf_ftq`` places 10 macros.

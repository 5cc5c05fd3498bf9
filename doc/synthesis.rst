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
threads (``SYN_THREADS=3``) on a busy machine, ``make synth-lvf_ifu`` took
71 s and ``make synth`` 291 s. The other units take up to about a minute.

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
produced it. Every row comes from ``make synth`` and ``make synth-TOP``
started between 21:48 and 22:02 UTC on the RTL of this landing, one run at a
time. ``make synth-table`` printed these tables, from which they were copied.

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
     - met
     - 681339
     - 129938
     - 142
     - 146290.5
     - 85
     - 14
     - ``u_regs.u_counters.count[64]/CLK`` to ``u_regs.u_counters.count[125]/D``
     - 2026-12-20T21:48:18Z (291 s)
   * - lvf_bpu
     - ``make synth-lvf_bpu``
     - met
     - 173503
     - 37481
     - 46
     - 39547.4
     - 3
     - 5
     - ``ftq.restart[236]`` to ``u_ras.state_q[39]/D``
     - 2026-12-20T21:56:08Z (70 s)
   * - lvf_ftq
     - ``make synth-lvf_ftq``
     - missed
     - 193762
     - 38562
     - 10
     - 29278.4
     - -113
     - 19
     - ``be_redirect[1211]`` to ``u_redirect.restart_data[48]/D``
     - 2026-12-20T21:57:20Z (59 s)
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
     - 2026-12-20T21:59:35Z (2 s)
   * - lvf_regs
     - ``make synth-lvf_regs``
     - met
     - 8853
     - 1710
     - 0
     - 1133.8
     - 381
     - 475
     - ``u_counters.count[1088]/CLK`` to ``u_counters.count[1148]/D``
     - 2026-12-20T21:59:31Z (2 s)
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
     - 2026-12-20T22:02:03Z (29 s)
   * - lvf_ifu
     - ``make synth-lvf_ifu``
     - met
     - 121078
     - 19950
     - 46
     - 27157.5
     - 172
     - 1
     - ``f5_pred[17]/CLK`` to ``u_uop_cache.skid_vaddr[0]/D``
     - 2026-12-20T21:58:20Z (71 s)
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
     - 2026-12-20T21:59:38Z (17 s)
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
     - 2026-12-20T21:59:56Z (18 s)

.. list-table:: Worst setup paths
   :header-rows: 1

   * - Slack (ps)
     - Top
     - Start
     - End
     - Endpoints
   * - -113
     - lvf_ftq
     - ``be_redirect[1211]``
     - ``u_redirect.restart_data[48]/D``
     - 49
   * - -5
     - lvf_ftq
     - ``bpu.s3_ptr[2]``
     - ``u_control.slot_live_q[4]/D``
     - 40
   * - 3
     - lvf_bpu
     - ``ftq.restart[236]``
     - ``u_ras.state_q[39]/D``
     - 49
   * - 85
     - lvf_top
     - ``u_regs.u_counters.count[64]/CLK``
     - ``u_regs.u_counters.count[125]/D``
     - 10
   * - 94
     - lvf_bpu
     - ``train_q[218]/CLK``
     - ``u_nlp.useful_q[34]/D``
     - 111
   * - 121
     - lvf_fetch_mem
     - ``f1_vaddr_q[13]/CLK``
     - ``f2_tlb_q[54]/D``
     - 38
   * - 130
     - lvf_top
     - ``u_bpu.train_q[210]/CLK``
     - ``u_bpu.u_ubtb.write_q[40]/D``
     - 2
   * - 131
     - lvf_top
     - ``u_ifu.f5_pred[18]/CLK``
     - ``u_fetch_mem.f1_vaddr_q[36]/D``
     - 50
   * - 131
     - lvf_top
     - ``u_fetch_mem.f1_vaddr_q[14]/CLK``
     - ``u_fetch_mem.f2_tlb_q[51]/D``
     - 30
   * - 145
     - lvf_top
     - ``u_ifu.f5_pred[18]/CLK``
     - ``u_ifu.u_uop_cache.skid_vaddr[0]/D``
     - 50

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
   * - lvf_ftq
     - OUT-027
     - the kept wire u_control.be_fire_copy of lvf_ftq is one net with the port ifu.flush[63], and its name goes

The s1 loop ends at the address pins of the FTB and TAGE macros. Each TAGE
bank is one 128 x 64 macro with its own copy of the last XOR of its read
address, as the Timing section of the branch prediction unit's document
describes. No TAGE address pin is among the thousand worst endpoints of
``make synth``, the last of which has 349 ps of slack.

Known issues
------------

The issues below were found by the runs of the results table, unless an
issue names another run.

1. ``make synth`` meets the clock by 85 ps. The worst endpoints are the
   64-bit increments of the performance counters (``u_regs.u_counters``),
   which synthesis builds as a ripple chain to save area, although the RTL
   spreads the carry by a prefix. Every other endpoint group has 130 ps or
   more. The s3 path from the BPU through the FTQ into the IFU's ``f5_chk``
   has 273 ps, the micro-op cache's path to ``f5_target`` 274 ps and the
   uBTB replacement state 249 ps.

2. The slack of a path can change by about 200 ps with edits elsewhere in the
   block, because synthesis trades the spare time of every path for area
   against its layout estimate, and not against the wire loads by fan-out
   that the Slack column uses. High fan-out nets on a path widen the
   difference. The path of the fetch memory from ``f2_vaddr_q`` to
   ``u_mshr`` ranged from -24 ps to 168 ps in runs of ``make synth`` whose
   RTL differed only in the FTQ and the BPU.

3. ``make synth-lvf_ftq`` misses the clock by 113 ps, from the back-end
   redirect port through the start PC read and the PC adder to the
   registered restart (``u_redirect.restart_data``), and by 5 ps from the s3
   pointer port to the live slots (``u_control.slot_live_q``). The unit run
   gives both ports 600 ps of input delay. In ``make synth`` the back-end
   redirect port has the same budget and the restart register still has
   150 ps. The s3 pointer comes from a BPU register there, and the live
   slots are not among the thousand worst endpoints.

4. ``make synth-lvf_bpu`` meets the clock by 3 ps, from the restart port to
   the return stack's state (``u_ras.state_q``). In ``make synth`` the
   restart comes from an FTQ register and the same endpoints have 336 ps.

5. Synthesis warns that the address muxes of the FTB ways share gates. They
   share the read of the head entry of their bank's write buffer, which
   synthesis does not copy. That input is not on the s1 loop, and each way's
   final mux stays its own, so the warning is expected.

6. In ``make synth-lvf_ftq`` the flush's copy of the back-end fire
   (``u_control.be_fire_copy``) drives the flush port alone, so synthesis
   warns that the kept wire takes the port's name. The warning is expected.

7. In the whole block every macro of the units is kept (142). The FTQ
   predictor meta RAM holds the 32-bit TAGE meta and is 8 macros of 32 x 46,
   so ``make synth-lvf_ftq`` places 10 macros.

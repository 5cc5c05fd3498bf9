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
threads of one run and ``SYN_TIMEOUT`` (1,800 s) its time limit. With TAGE-SC
in the BPU (two threads a run, with simulations beside it), ``make
synth-lvf_bpu`` took 273 s and ``make synth`` 943 s. Before it, the other
units took up to 24 s.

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
``lvf_commit`` come from runs started between 16:54 and 17:18 UTC on the RTL
with TAGE-SC, whose predictor package all four read. The other rows come
from ``make synth-units`` started at 15:51 UTC on earlier RTL, whose logic
in those units has not changed since. ``make synth-table`` prints such a table, from
which these rows were copied.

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
   * - ``lvf_top``
     - ``make synth``
     - met
     - 663,056
     - 120,612
     - 84
     - 131,018.5
     - 185
     - 112
     - ``u_bpu.sc_train_meta_q[30]`` to ``u_bpu.u_tage_sc.u_sc.theta_q[7]``
   * - ``lvf_bpu``
     - ``make synth-lvf_bpu``
     - met
     - 280,428
     - 48,617
     - 40
     - 50,037.0
     - 59
     - 19
     - ``train_q[23]`` to ``u_nlp.useful_q[31]``
   * - ``lvf_ftq``
     - ``make synth-lvf_ftq``
     - met
     - 191,571
     - 38,366
     - 4
     - 28,720.0
     - 151
     - 10
     - port ``be_redirect[1212]`` to ``u_redirect.restart_data[48]``
   * - ``lvf_commit``
     - ``make synth-lvf_commit``
     - met
     - 8,352
     - 2,308
     - 0
     - 1,203.1
     - 753
     - 822
     - ``head_q[55]`` to ``decoded_q[3]``
   * - ``lvf_regs``
     - ``make synth-lvf_regs``
     - met
     - 247
     - 41
     - 0
     - 29.5
     - 1,160
     - 1,190
     - port ``parity_error`` to ``parity_errors_q[31]``
   * - ``lvf_fetch_mem``
     - ``make synth-lvf_fetch_mem``
     - met
     - 108,395
     - 20,262
     - 40
     - 38,809.1
     - 150
     - 99
     - ``f2_vaddr_q[6]`` to ``u_mshr.state_q[11]``
   * - ``lvf_ifu``
     - ``make synth-lvf_ifu``
     - met
     - 37,924
     - 5,331
     - 0
     - 4,973.9
     - 166
     - 30
     - ``f5_pred[18]`` to port ``mem.req_vaddr[14]``
   * - ``lvf_ibuf``
     - ``make synth-lvf_ibuf``
     - met
     - 71,017
     - 11,802
     - 0
     - 9,310.8
     - 685
     - 126
     - ``rd_bank[1]`` to ``dlv_pc[154]``

Worst paths
~~~~~~~~~~~

The table gives the worst setup paths of ``make synth`` in the table above,
one line for each group of bits that share the start and end registers or
ports. Endpoints counts the bits of the group among the thousand worst
endpoints of that run.

.. list-table:: Worst setup paths of ``make synth``, started 2026-12-20 at 17:00 UTC
   :header-rows: 1

   * - Slack (ps)
     - Top
     - Start
     - End
     - Endpoints
   * - 185
     - ``lvf_top``
     - ``u_bpu.sc_train_meta_q[30]``
     - ``u_bpu.u_tage_sc.u_sc.theta_q[7]``
     - 3
   * - 204
     - ``lvf_top``
     - ``u_bpu.u_history.s1_state_q[105]``
     - address pins of the T3 bank macros
     - 4
   * - 265
     - ``lvf_top``
     - ``u_bpu.s1_pc_q[8]``
     - address pins of the T1 bank macros
     - 4
   * - 306
     - ``lvf_top``
     - port ``rd_ftq_ptr[1]``
     - address pins of the T1 bank macros
     - 8
   * - 326
     - ``lvf_top``
     - port ``ptw_resp_id``
     - ``u_fetch_mem.u_itlb.entry_q[1141]``
     - 904
   * - 329
     - ``lvf_top``
     - port ``ptw_resp_id``
     - ``u_fetch_mem.u_itlb.valid_q[15]``
     - 7
   * - 343
     - ``lvf_top``
     - ``u_bpu.train_q[208]``
     - ``u_bpu.u_ftb.g_bank[1].u_wbuf.entries[2][35]``
     - 15
   * - 346
     - ``lvf_top``
     - ``u_bpu.train_q[208]``
     - ``u_bpu.u_ubtb.write_q[39]``
     - 2
   * - 349
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_ifu.f3_data[144]``
     - 42
   * - 361
     - ``lvf_top``
     - ``u_ifu.f5_pred[17]``
     - ``u_ftq.u_redirect.restart_data[56]``
     - 1

Start and end points are registers unless they are named as ports.

The s1 loop ends at the address pins of the FTB and TAGE macros. The TAGE
ones are the second worst paths of ``make synth`` above, from the history
and start PC of s1 through the s0 select and the index hash. The FTB ones
are not among its thousand worst endpoints, the last of which has 377 ps of
slack. When one gate drove the address pins of all four ways of an FTB bank,
the same target missed the clock by 177 ps on them. When each TAGE bank was
eight 32 x 46 macros, whose address pins one gate drove for all four banks
of a table, ``make synth-lvf_bpu`` missed the clock by 4,493 ps there. Each
bank is now one 128 x 64 macro holding two rows per word, as the TAGE-SC
section of the branch prediction unit's document gives it.

The uBTB update path is not among those endpoints either. When training
wrote the uBTB entries in the cycle of the packet, ``make synth`` met the
clock by only 27 ps, from ``u_bpu.s2_pc_q`` through the s2 override, the s1
touch and the uBTB victim to the write enables of ``u_bpu.u_ubtb.payload_q``
(664 of its thousand worst endpoints). With the write registered but the
victim still taken after the s1 touch, the same target missed the clock by
16 ps, from ``u_ftq.u_control.ifu_ptr_q`` through ``enq_ready`` to
``u_bpu.u_ubtb.plru_q``. The uBTB now prepares its replacement state for
both outcomes of the touch, as the Timing section of the branch prediction
unit's document describes, and its worst endpoint is the write register
(``u_bpu.u_ubtb.write_q``, 346 ps from ``u_bpu.train_q``).

Known issues
------------

The issues below were found by the runs of the results table, unless an
issue names another run.

1. In ``make synth`` the whole block meets the clock by 185 ps, on the SC
   threshold update from the held training meta
   (``u_bpu.sc_train_meta_q`` to ``u_bpu.u_tage_sc.u_sc.theta_q``),
   followed by the s1 loop to the TAGE bank addresses at 204 ps. The fetch
   memory holds 911 of the thousand worst endpoints, from the walker
   response port ``ptw_resp_id`` to the ITLB entries at 326 ps. In the
   earlier runs without TAGE-SC the worst path was the back-end redirect
   port to ``u_fetch_mem.u_rq.line_wait_q`` at 70 ps, which is not among
   the thousand worst endpoints now (see item 2). ``make synth-lvf_bpu``
   meets the clock by 59 ps, from ``train_q`` to the NLP useful bits, a
   path that the whole block times at more than 377 ps.

2. The slack of a path can change by about 200 ps with edits elsewhere in the
   block, because synthesis trades the spare time of every path for area
   against its layout estimate, and not against the wire loads by fan-out
   that the Slack column uses. High fan-out nets on a path widen the
   difference. The path of the fetch memory from ``f2_vaddr_q`` to
   ``u_mshr`` ranged from -24 ps to 168 ps in runs of ``make synth`` whose
   RTL differed only in the FTQ and the BPU.

3. ``make synth-lvf_ftq`` meets the clock by 151 ps, from the back-end
   redirect port through the start PC read and the PC adder to the
   registered restart (``u_redirect.restart_data``). In the whole block the
   same path is not among the thousand worst endpoints.

4. Synthesis warns that the address muxes of the FTB ways share gates. They
   share the read of the head entry of their bank's write buffer, which
   synthesis does not copy. That input is not on the s1 loop, and each way's
   final mux stays its own, so the warning is expected.

5. In the whole block every macro of the units is kept (84). Earlier runs
   removed 4 of the 6 macros of the FTQ predictor meta RAM, because nothing
   read those columns of the meta before TAGE-SC. The meta is now 24 bits
   narrower, and ``make synth-lvf_ftq`` places 4 macros where it placed 8.

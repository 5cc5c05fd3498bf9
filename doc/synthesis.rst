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
threads of one run and ``SYN_TIMEOUT`` (1,800 s) its time limit. In the
runs of the results below (``make synth`` beside ``make -j3 synth-units``,
two threads a run), a unit took up to 24 s and the whole block 114 s.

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
produced it. The ``lvf_top`` row comes from a run of ``make synth`` started
2026-12-20 at 18:11 UTC, on the RTL with the prefetcher and with the request
queue's kills taken one cycle late. The unit rows come from ``make
synth-units``, started at 15:51 UTC on the RTL before those changes, so the
``lvf_fetch_mem`` and ``lvf_ftq`` rows do not include them. ``make
synth-table`` prints the same table, from which these rows were copied.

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

.. list-table:: Synthesis at the slow corner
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
     - 441,218
     - 81,214
     - 68
     - 94,646.7
     - 9
     - 1
     - ``u_bpu.s1_pc_q[9]`` to ``u_bpu.u_ubtb.plru_q[26]``
   * - ``lvf_bpu``
     - ``make synth-lvf_bpu``
     - met
     - 92,865
     - 18,914
     - 24
     - 21,569.6
     - 297
     - 2
     - ``train_q[210]`` to ``u_ftb.g_bank[0].u_wbuf.entries[2][35]``
   * - ``lvf_ftq``
     - ``make synth-lvf_ftq``
     - met
     - 191,772
     - 38,367
     - 8
     - 28,812.4
     - 78
     - 85
     - port ``be_redirect[1212]`` to ``u_redirect.restart_data[47]``
   * - ``lvf_commit``
     - ``make synth-lvf_commit``
     - met
     - 8,604
     - 2,380
     - 0
     - 1,237.8
     - 772
     - 793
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

The table gives the worst setup paths of the runs above, one line for each
group of bits that share the start and end registers or ports. Endpoints
counts the bits of the group among the thousand worst endpoints of that run.

.. list-table:: Worst setup paths, from the runs of the table above
   :header-rows: 1

   * - Slack (ps)
     - Top
     - Start
     - End
     - Endpoints
   * - 9
     - ``lvf_top``
     - ``u_bpu.s1_pc_q``
     - ``u_bpu.u_ubtb.plru_q``
     - 24
   * - 78
     - ``lvf_ftq``
     - port ``be_redirect[1212]``
     - ``u_redirect.restart_data[47]``
     - 35
   * - 160
     - ``lvf_top``
     - ``u_bpu.train_q``
     - ``u_bpu.u_ubtb.write_q``
     - 2
   * - 163
     - ``lvf_top``
     - port ``rd_ftq_ptr``
     - ``u_ftq.u_entry_state.sent_q``
     - 41
   * - 198
     - ``lvf_top``
     - ``u_bpu.train_q``
     - ``u_bpu.u_nlp.useful_q``
     - 127
   * - 199
     - ``lvf_top``
     - ``u_bpu.train_q``
     - ``u_bpu.u_ftb.g_bank.u_wbuf.entries``
     - 16
   * - 209
     - ``lvf_top``
     - port ``rd_ftq_ptr``
     - ``u_ftq.u_control.ifu_ptr_q``
     - 7
   * - 247
     - ``lvf_top``
     - ``u_bpu.s1_pc_q``
     - ``u_bpu.u_ubtb.write_q``
     - 1
   * - 250
     - ``lvf_top``
     - ``u_bpu.s1_pc_q``
     - ``u_ftq.u_targets.entries``
     - 138
   * - 252
     - ``lvf_top``
     - ``u_bpu.train_q``
     - ``u_bpu.u_nlp.valid_q``
     - 120

Start and end points are registers unless they are named as ports.

The s1 loop ends at the address pins of the FTB macros. Those paths are not
among the thousand worst endpoints of ``make synth`` above, the last of which
has 292 ps of slack. When one gate drove the address pins of all four ways of
a bank, the same target missed the clock by 177 ps on them.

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
(``u_bpu.u_ubtb.write_q``, 199 ps from ``u_bpu.train_q``).

Known issues
------------

The issues below were found by the runs of the results table, unless an
issue names another run.

1. In ``make synth`` the whole block meets the clock by 9 ps, on the
   uBTB touch path from ``u_bpu.s1_pc_q`` to ``u_bpu.u_ubtb.plru_q``, and the
   estimate after layout is 1 ps, from ``u_ifu.f5_block`` to
   ``u_ifu.f5_lanes``. Neither path changed in this RTL. The same uBTB path
   ranged from -6 ps to 120 ps in the runs of the intermediate RTL below,
   whose BPU RTL was the same (see item 2).

   The back-end redirect port no longer reaches the fetch memory's request
   queue. The queue marks the requests that a kill removes and drops them in
   the next cycle, and it checks its room for a new request from flops, so
   the kill inputs reach only the queue's kill marks, the valid flags of F1
   and F2, ``req_ready`` and the F1 request fields. Before this change the
   port reached ``u_fetch_mem.u_rq.line_wait_q`` through the kill count and
   the push index, at 70 ps (estimate 4 ps). In the run of the table, the
   worst path from the port ends at ``u_ftq.u_entry_state.sent_q`` (163 ps),
   no path from the port into the fetch memory is among the thousand worst
   endpoints (the last has 346 ps), and the fetch memory holds 38 of them,
   the worst at 259 ps from ``u_fetch_mem.f1_vaddr_q`` to
   ``u_fetch_mem.f2_tlb_q``. The back-end redirect latency is unchanged (at
   most 6 cycles, ``make test-top_latency_cache``).

   Intermediate runs of ``make synth`` on the way found three paths that the
   prefetcher and the changes above had made critical, each fixed before the
   run of the table. With the prefetch walk in use, the path from
   ``ptw_resp_id`` to the ITLB entries met the clock by 24 ps, so the ITLB
   now compares both walk slots with its entries ahead of a response. The
   prefetch probe's tag address missed the clock by 152 ps while it waited
   for the prefetch ITLB lookup, so the probe now reads the tags without it.
   The path from ``u_fetch_mem.f2_vaddr_q`` through the PMP bounds check to
   ``u_fetch_mem.u_mshr.state_q`` missed by 197 ps and by 62 ps in runs
   that differed elsewhere in the fetch memory, so the PMP now picks its
   entry as a one-hot AND-OR and compares bounds in 8-bit chunks. The parity
   event left out a fill in the cycle of the event, which put the fill's
   victim choice on the path to ``u_regs.parity_errors_q`` with an estimate
   of 0 ps, so the event no longer does.

2. The slack of a path can change by about 200 ps with edits elsewhere in the
   block, because synthesis trades the spare time of every path for area
   against its layout estimate, and not against the wire loads by fan-out
   that the Slack column uses. High fan-out nets on a path widen the
   difference. The path of the fetch memory from ``f2_vaddr_q`` to
   ``u_mshr`` ranged from -24 ps to 168 ps in runs of ``make synth`` whose
   RTL differed only in the FTQ and the BPU.

3. ``make synth-lvf_ftq`` meets the clock by 78 ps, from the back-end
   redirect port through the start PC read and the PC adder to the
   registered restart (``u_redirect.restart_data``). In the whole block the
   same path is not among the thousand worst endpoints.

4. Synthesis warns that the address muxes of the FTB ways share gates. They
   share the read of the head entry of their bank's write buffer, which
   synthesis does not copy. That input is not on the s1 loop, and each way's
   final mux stays its own, so the warning is expected.

5. In the whole block, 4 of the 6 macros of the FTQ predictor meta RAM are
   removed, because nothing reads those columns of the meta yet. The unit run
   of ``lvf_ftq`` keeps all 6, so the block has 68 macros where the units
   have 72.

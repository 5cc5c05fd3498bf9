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
runs of the results below (``make -j4 synth-units synth``, four runs of two
threads at a time on eight cores), a unit took up to 48 s and the whole block
185 s.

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

The table lists the results per top. All rows come from one call of ``make
-j4 synth-units synth``, in which every run read the same RTL, and each row
names the target that produced it. ``make synth-table`` prints the same
table, from which these rows were copied.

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

.. list-table:: Synthesis at the slow corner, runs started 2026-12-20 between 13:21:59 and 13:22:26 UTC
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
     - 415,263
     - 77,071
     - 68
     - 91,082.7
     - 41
     - 144
     - ``u_ftq.u_control.commit_ptr_q[1]`` to ``u_ftq.u_control.ifu_ptr_q[0]``
   * - ``lvf_bpu``
     - ``make synth-lvf_bpu``
     - met
     - 77,615
     - 15,087
     - 24
     - 19,261.5
     - 128
     - 3
     - ``train_q[210]`` to ``u_ftb.g_bank[0].u_wbuf.entries[1][36]``
   * - ``lvf_ftq``
     - ``make synth-lvf_ftq``
     - met
     - 192,903
     - 38,264
     - 8
     - 28,909.8
     - 234
     - 77
     - port ``be_redirect[1219]`` to ``u_redirect.restart_data[45]``
   * - ``lvf_commit``
     - ``make synth-lvf_commit``
     - met
     - 8,582
     - 2,380
     - 0
     - 1,236.4
     - 629
     - 604
     - ``decoded_q[196]`` to ``packet_q[316]``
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
   * - 41
     - ``lvf_top``
     - ``u_ftq.u_control.commit_ptr_q[1]``
     - ``u_ftq.u_control.ifu_ptr_q[0]``
     - 7
   * - 79
     - ``lvf_top``
     - ``u_bpu.train_q[210]``
     - ``u_bpu.u_ubtb.payload_q[13][36]``
     - 64
   * - 87
     - ``lvf_top``
     - ``u_ifu.f5_pred[13]``
     - ``u_ftq.u_entry_state.mispredict_q[70]``
     - 84
   * - 87
     - ``lvf_top``
     - ``u_bpu.train_q[210]``
     - ``u_bpu.u_ftb.g_bank[0].u_wbuf.entries[3][36]``
     - 16
   * - 125
     - ``lvf_top``
     - ``u_fetch_mem.f2_vaddr_q[6]``
     - ``u_ifu.f3_data[165]``
     - 225
   * - 128
     - ``lvf_bpu``
     - ``train_q[210]``
     - ``u_ftb.g_bank[0].u_wbuf.entries[1][36]``
     - 16
   * - 135
     - ``lvf_bpu``
     - ``train_q[210]``
     - ``u_ubtb.payload_q[16][36]``
     - 64
   * - 138
     - ``lvf_top``
     - ``u_fetch_mem.f2_vaddr_q[6]``
     - ``u_fetch_mem.u_mshr.older_q[14]``
     - 9
   * - 139
     - ``lvf_top``
     - ``u_ftq.u_control.commit_ptr_q[1]``
     - ``u_fetch_mem.u_rq.walk_wait_q[3]``
     - 1
   * - 150
     - ``lvf_fetch_mem``
     - ``f2_vaddr_q[6]``
     - ``u_mshr.state_q[11]``
     - 8

Start and end points are registers unless they are named as ports.

The s1 loop ends at the address pins of the FTB macros. Those paths are not
among the thousand worst endpoints of ``make synth`` above, the last of which
has 283 ps of slack. When one gate drove the address pins of all four ways of
a bank, the same target missed the clock by 177 ps on them.

Known issues
------------

The issues below were found by the runs of the results table, unless an
issue names another run.

1. The whole block meets the clock by 41 ps, on the path from the FTQ commit
   pointer to the IFU pointer (``u_ftq.u_control.commit_ptr_q`` to
   ``u_ftq.u_control.ifu_ptr_q``). The margin of this path changes with edits
   elsewhere in the block. A run of ``make synth`` whose RTL differed only in
   the form of the FTB address muxes missed by 85 ps on it, with 23 of its
   thousand worst endpoints below zero, all starting at the commit pointer.
   In the same form, ``make synth-lvf_bpu`` missed by 1 ps on the NLP
   training path from ``train_q`` to ``u_nlp.valid_q``.

2. Synthesis warns that the address muxes of the FTB ways share gates. They
   share the read of the head entry of their bank's write buffer, which
   synthesis does not copy. That input is not on the s1 loop, and each way's
   final mux stays its own, so the warning is expected.

3. In the whole block, 4 of the 6 macros of the FTQ predictor meta RAM are
   removed, because nothing reads those columns of the meta yet. The unit run
   of ``lvf_ftq`` keeps all 6, so the block has 68 macros where the units
   have 72.

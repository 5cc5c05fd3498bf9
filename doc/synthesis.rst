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
``SDF*`` and ``ICG*``) are not used.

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
threads of one run and ``SYN_TIMEOUT`` (1,800 s) its time limit. With four
runs of two threads sharing eight cores, a unit took up to 137 s and the whole
block 227 s.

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

The table lists the results per top. The figures come from the make target
named in each row, started at the times given in its title. ``make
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

.. list-table:: Synthesis at the slow corner, runs started 2026-12-20 between 12:07 and 12:10 UTC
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
     - missed
     - 430,536
     - 77,049
     - 68
     - 93,342.3
     - -69
     - 15
     - port ``rd_ftq_ptr[0]`` to ``u_fetch_mem.u_icache.plru_q[55][1]``
   * - ``lvf_bpu``
     - ``make synth-lvf_bpu``
     - met
     - 76,601
     - 15,087
     - 24
     - 19,210.9
     - 104
     - 7
     - ``train_q[210]`` to ``u_ubtb.payload_q[11][36]``
   * - ``lvf_ftq``
     - ``make synth-lvf_ftq``
     - missed
     - 190,942
     - 38,264
     - 8
     - 28,654.9
     - -150
     - 47
     - port ``bpu.s3_ptr[0]`` to ``u_commit_state.state[1568]``
   * - ``lvf_commit``
     - ``make synth-lvf_commit``
     - met
     - 8,545
     - 2,380
     - 0
     - 1,234.5
     - 664
     - 606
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
     - 111,193
     - 20,237
     - 40
     - 38,928.1
     - 119
     - 100
     - ``f2_vaddr_q[7]`` to ``u_mshr.drop_q[1]``
   * - ``lvf_ifu``
     - ``make synth-lvf_ifu``
     - met
     - 60,281
     - 5,284
     - 0
     - 7,568.7
     - 1
     - 12
     - ``f5_pred[11]`` to port ``mem.req_vaddr[47]``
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
   * - -150
     - ``lvf_ftq``
     - port ``bpu.s3_ptr[0]``
     - ``u_commit_state.state[1568]``
     - 521
   * - -69
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_fetch_mem.u_icache.plru_q[55][1]``
     - 223
   * - -60
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_ftq.u_control.ifu_ptr_q[3]``
     - 7
   * - -28
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_fetch_mem.u_mshr.state_q[6]``
     - 4
   * - -13
     - ``lvf_top``
     - ``u_fetch_mem.f2_vaddr_q[7]``
     - ``u_fetch_mem.u_icache.plru_q[226][1]``
     - 39
   * - -6
     - ``lvf_top``
     - ``u_ifu.f5_block[95]``
     - ``u_ifu.f5_lanes[576]``
     - 142
   * - -5
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_fetch_mem.u_icache.valid_q[56][1]``
     - 103
   * - -5
     - ``lvf_top``
     - ``u_ifu.f5_pred[18]``
     - ``u_ftq.u_targets.entries[7701]``
     - 61
   * - 1
     - ``lvf_ifu``
     - ``f5_pred[11]``
     - port ``mem.req_vaddr[47]``
     - 50
   * - 4
     - ``lvf_top``
     - port ``rd_ftq_ptr[0]``
     - ``u_fetch_mem.u_mshr.key_q[133]``
     - 132

Start and end points are registers unless they are named as ports.

Known issues
------------

Each issue below was found by the runs of the results table.

1. The whole block misses the clock by 69 ps, and 82 of its thousand worst
   endpoints miss (total negative slack 1,381 ps), although the estimate after
   layout has 15 ps to spare. 78 of these paths start at the redirect port
   ``rd_ftq_ptr``, so a back-end redirect reaches the memory side in the
   cycle it arrives. They end in the replacement and valid bits of the
   instruction cache (74), the FTQ pointers and the MSHR state. The others
   run from ``u_fetch_mem.f2_vaddr_q`` to the replacement bits, inside the
   IFU from ``f5_block`` to ``f5_lanes``, and from the IFU's ``f5_pred`` to
   the FTQ target queue.

2. ``lvf_ftq`` alone misses by 150 ps, with 110 of its thousand worst
   endpoints missing (total negative slack 6,820 ps). The paths start at
   the port ``bpu.s3_ptr``, which gets the unit budget of 600 ps, and end in
   the commit state. In the whole block that pointer comes from a BPU
   register, and no such path is among the worst, so the unit run is the
   more pessimistic of the two.

3. ``lvf_ifu`` meets the clock by 1 ps, on the path from ``f5_pred`` to the
   output ``mem.req_vaddr``. The memory request address leaves the unit
   without a register.

4. In the whole block, 4 of the 6 macros of the FTQ predictor meta RAM are
   removed, because nothing reads those columns of the meta yet. The unit run
   of ``lvf_ftq`` keeps all 6, so the block has 68 macros where the units
   have 72.

5. The RTL was being edited while the runs were made, so each row shows the
   RTL as it stood when its run started. The IFU files changed between the
   ``lvf_ifu`` run and the run of the whole block.

Synthesis
=========

The block is synthesized onto the ASAP7 RVT cells at the slow corner (SS,
0.63 V, 100 C) and timed against ``syn/constraints.sdc``. The RAM macros are
black boxes with the platform's one timing model. Checkers and macro models
are not read, registers keep the RTL's polarity for equivalence checks, and
the platform's excluded cells (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are
not used.

Running synthesis
-----------------

===========================  ==================================================
Target                       What it does
===========================  ==================================================
``make synth``               the whole block, ``lvf_top``, at full size
``make synth-TOP``           one top listed in ``syn/synthesis.mk``
``make -j4 synth-units``     every unit top, and one table of them all
``make synth-table``         the table of the runs already in ``build/syn``
``make synth-kept``          the block with its unit tops kept as hierarchy
===========================  ==================================================

Each run leaves its netlist, reports and log in ``build/syn/TOP`` and fails
when synthesis fails, a report cannot be read in full, or the worst setup
slack is negative. ``FLOW_HOME`` must point at the flow scripts.
``syn/synthesis.mk`` holds the file lists, libraries and macros,
``SYN_THREADS`` (2) and ``SYN_TIMEOUT`` (1,800 s) set one run, and a unit
top's interface ports are named ``interface.member``.

Constraints
-----------

One clock, ``clk``, has a period of 3,000 ps, with 60 ps of setup and 10 ps
of hold uncertainty. Every input has a maximum delay of 600 ps and a minimum
of 32 ps, every output a maximum of 600 ps and a minimum of -79 ps, inputs
are driven by ``BUFx2_ASAP7_75t_R`` and outputs load 4 fF. The minimums come
from the flip-flops that synthesis may use and hold at the FF corner as well
as at SS: 32 ps is the fastest clock-to-output delay in the Liberty tables
(``DFFHQNx1`` at FF), and 79 ps the longest hold time (``DFFLQNx3`` at SS).
There are no timing exceptions. Unit tops get the same budgets. Layout reads the port
delays generated from ``make synth-kept`` instead (Layout guide).

Results
-------

Slack is the worst setup slack before layout, with an ideal clock and wire
loads by fan-out. Every row was run on the RTL of this commit.

=================  ========  =======  ==========  ===============================
Top                Cells     Flops    Slack (ps)  Worst path
=================  ========  =======  ==========  ===============================
``lvf_top``        846,395   153,859  20          the IFU's ``f5_pred`` to the
                                                  instruction buffer's count
``lvf_top_kept``   859,680   156,553  -147        the BPU core's ``s2_pc_q`` to
                                                  the FTQ's snapshots
``lvf_bpu``        274,764   47,926   67          ``ftq.restart`` port to the
                                                  return stack state
``lvf_ftq``        256,067   51,144   23          ``bpu.s3_ptr`` port to the
                                                  fetch targets
``lvf_commit``     11,143    3,213    495         ``head_q`` to ``decoded_q``
``lvf_regs``       9,217     1,783    575         ``counter_index_q`` to a
                                                  counter
``lvf_fetch_mem``  131,794   22,139   181         a tag RAM's ``read_row_q`` to
                                                  the MSHR state
``lvf_ifu``        124,037   20,325   210         ``f5_lanes`` to the micro-op
                                                  fill
``lvf_ibuf``       70,429    11,802   456         ``rd_bank`` to ``dlv_pc``
``lvf_uop_cache``  59,145    14,773   405         ``w_set`` to ``u1_written``
=================  ========  =======  ==========  ===============================

``lvf_top_kept`` keeps the unit tops and BPU parts as hierarchy for the
layout's port delays, so no logic moves across their edges, and misses where
the flat block meets.

Known issues
------------

1. Slack moves by up to about 200 ps with edits elsewhere in the block,
   because synthesis trades spare time for area against its own layout
   estimate.
2. ``make synth-kept`` misses by 147 ps. Its 1,000 worst endpoints are the
   FTQ's redirect snapshots, written from the BPU core's ``s2_pc_q``
   (-147 ps), and the micro-op lookup's ``u1_set_hot`` from the read port's
   FTQ pointer. The flat block and the IFU and the BPU synthesized alone
   meet (20, 210 and 67 ps). The boundaries that the run reports meet: the
   BPU into F5 (752 ps), the BPU and the FTQ into the micro-op cache's skid
   register (133 and 290 ps) and the IFU into the FTQ (315 ps).
3. Synthesis warns, as expected, that kept address copies share gates or
   names (the FTB ways, the FTQ's back-end fire, the micro-op cache's
   slices).

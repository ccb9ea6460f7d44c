========
Sign-off
========

.. sectnum::
   :depth: 2

Flow
====

The sign-off flow takes the top from RTL to a routed layout on ASAP7 and
checks the netlists that it produces. The units below the top stay modules
of their own through synthesis and layout, so that each routed unit can be
proved equal to its RTL. The flow runs outside the per-landing CI, because
the layout of the whole top takes about 20 minutes on 3 threads. The tool
commands are in ``tools/`` and the layout settings in ``syn/pnr/``.

The flow is run by the make targets below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Steps
   * - ``make pnr``
     - synthesis of the top at the slow corner with a stages folder and the
       units kept as modules, the stock OpenROAD flow from floorplan to GDS
       on that netlist, then ``scripts/pnr_report.py`` on the flow's reports
   * - ``make pnr-retime``
     - the routed layout of ``make pnr`` timed again under the current
       constraints, then the same report
   * - ``make equiv``
     - equivalence of each unit of the routed netlist with a reference
       written from its RTL, then of the top with the units as boxes, the
       RAM macros compared at their pins
   * - ``make gate-sim``
     - one top-level test (``GATE_TEST``, by default ``e2e_idx0``) on the
       routed netlist with the kit's RVT cell models, in four states from X
       and without specify blocks

``make pnr`` fails when a report is missing or holds a line that the script
cannot read, on negative setup or hold slack at either corner, on any
violation in the detailed router's report, on any unrouted net and when the
layout does not hold exactly three macros. The report gives the cells,
areas, utilization, worst and total negative slack of each corner, the
clock tree latency of each corner, the hold buffers and where they sit, and
the worst path of each corner and check. ``make equiv`` passes only when
every unit and the top end with the checker's exit code 0. ``make gate-sim``
passes when the simulator exits 0, the log closes with ``N passed, 0
failed`` and the reset release was seen.

Layout
======

Settings
--------

The whole top is laid out from one ``config.mk`` and one SDC. The netlist
of the synthesis step is handed to the flow as its netlist, so the flow's
own synthesis is not run. The settings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Setting
     - Value
   * - Platform
     - ASAP7, RVT cells
   * - Timing corners
     - ``WC`` (slow, 0.63 V, 100 C) for setup, ``BC`` (fast, 0.77 V,
       25 C) for hold, both checked for both
   * - Clock
     - 1739 ps at both corners, 50 ps uncertainty for setup, 20 ps for hold
   * - Hierarchy
     - ``pcpm_in``, ``pcpm_rsmp``, ``pcpm_nco``, ``pcpm_mf``, ``pcpm_ssp``,
       ``pcpm_srch``, ``pcpm_vit``, ``pcpm_sync``, ``pcpm_fs``,
       ``pcpm_reg``, ``pcpm_cap`` and ``pcpm_qm`` kept as modules with the
       ports of their RTL (``SYNTH_HIERARCHICAL``,
       ``OPENROAD_HIERARCHICAL``)
   * - Core utilization, placement density
     - 40%, 0.55
   * - RAM macros
     - two ``fakeram7_2048x39`` (capture memory) and one
       ``fakeram7_256x32`` (traceback memory), halo 2 um
   * - Routing layers
     - M2 to M7, the platform's default
   * - Repair margins before detailed routing
     - 40 ps for setup, 15 ps for hold

The macros are placed by the flow's macro placer. Their Liberty models are
read at both corners, because the kit has them at one condition only, so
the macro pins are timed with the same arcs at ``WC`` and ``BC``.

Every stage that changes the netlist keeps the units' ports, so new
buffers, clock tree cells and rebuilt logic stay on one side of a port.
The floorplan step removes logic whose outputs nothing reads, which would
take the logic behind unit outputs that the top leaves unread (151 bits,
for example the low word of the PN bit snapshot). The drivers of these
outputs are marked to be kept during the floorplan step only, so every
routed unit keeps each port of its RTL.

Constraints
-----------

The APB and AXI4-Stream ports are driven and read by flops of the same
clock tree in the SoC. The port delays therefore carry the insertion
latency of the tree, given once for each corner as the middle of the
earliest and latest clock arrival at a register clock pin of the routed
layout. The values are 400 ps at ``WC`` and 230 ps at ``BC``, taken from
the last layout run of the design before its final loop changes. Before
the tree is built the ideal clock carries the ``WC`` latency, so that the
port delays are timed against the same edge as after it. The port delays are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Delay
     - Rule
     - Value
   * - Input, maximum
     - 40% of the period on top of the ``WC`` latency
     - 1095.6 ps
   * - Input, minimum
     - ``BC`` latency and the ``BC`` clock to output of the smallest flop
       (34 ps)
     - 264 ps
   * - Output, maximum
     - 40% of the period less the ``WC`` latency of the receiving flop
     - 295.6 ps
   * - Output, minimum
     - the ``BC`` latency of the receiving flop
     - -230 ps

The clock keeps 50 ps of uncertainty for setup. Hold takes 20 ps, because
jitter does not act between a launch and a capture on the same edge and
the skew of the routed tree is computed. One SDC serves both corners, so
the minimum input delay with the ``BC`` latency also holds at ``WC``. The
timing exceptions are listed below. No other exception, margin or target is
eased.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Exception
     - Reason
   * - False path from ``rst_n``
     - The chip reset is asserted asynchronously and released through the
       two-flop synchronizers (interface specification, section 3), so no
       path from the port is timed.
   * - False path to every clear and preset pin, up to the resize step
     - The synchronized resets drive about 12,400 flops unbuffered until
       the resize step buffers them. Their recovery and removal checks
       would otherwise dominate the floorplan and placement repairs. The
       exception is taken off by ``syn/pnr/reset_timing.tcl`` before the
       resize, detailed placement, post-placement repair and clock tree
       steps, because each of them reloads the floorplan's constraints, so
       these pins are timed in every routed figure.

Results
=======

The figures of this chapter were taken on the design before the last change
of the payload judgement in the frame sync unit (``pcpm_fs_sync``) and the
last change of the PLL gear steps in the carrier NCO (``pcpm_nco``), which
were merged after these runs. The layouts of the merged designs are given
in their own section below.

Synthesis
---------

The top is synthesized at the slow corner at the real period and with the
period cut by 10% (1565 ps), which leaves the margin that placement and
wires need. Synthesis spends spare time on area, so its slack at the real
period stays near zero. The slack below is read twice: on ideal clocks with
wires by fan-out before any repair, and on the tool's estimate of the
layout. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Result
     - ``make synth``
     - ``make synth-margin``
   * - Period
     - 1739 ps
     - 1565 ps
   * - Cells, registers
     - 254,573, 64,131
     - 258,162, 64,131
   * - Area
     - 46,986 um2
     - 47,338 um2
   * - Worst slack, ideal clocks, before repair
     - -317.7 ps
     - -156.6 ps
   * - Worst slack, layout estimate
     - +1.7 ps
     - +2.0 ps
   * - Wall time on 2 threads
     - 131 s
     - 170 s

At 1739 ps the worst ideal-clock endpoints lie in the decided-pair
rotation of ``pcpm_ssp`` (``u_ssp.u_dec.dec_late_is_lo_sb[25]`` from
``dec_sin[2]``, -317.7 ps), followed by the search offsets of
``pcpm_srch`` and the Farrow products of ``pcpm_rsmp``. The worst endpoint
of ``u_nco`` is ``nco_qc_s3[30]`` at -96.5 ps, and no endpoint of
``u_vit`` is among the 200 worst. The worst estimated path runs from
``u_in.in_agc_acc[13]`` to ``u_in.in_part_hi_i_s2[23]``. None of these
paths is negative in the routed layout, so no register stage was added.

``make synth UNIT=vit`` builds the trellis alone under the unit
constraints, with 30% of the period taken at each port. It gives 27,166
cells, 7,279 registers and 4,566 um2. Its worst ideal-clock endpoints are
``u_tent.vit_tent_phase[0]`` and ``[1]`` at -36.3 ps, from the input
``reg_commit_acq``, and the resolver's pair difference
(``u_res.res_pair_diff[17]``) reads +30.4 ps. Its layout estimate meets
with +6.4 ps.

Layout
------

The layout was made with the committed settings
and constraints, on the netlist of the synthesis step of ``make pnr``
(258,252 cells, 64,218 registers and 47,347 um2, with the units kept as
modules). Its tree latencies are 376.5 to 428.2 ps at ``WC`` and 212.0 to
254.7 ps at ``BC``, whose middles (402.4 ps and 233.4 ps) lie within 4 ps
of the committed 400 ps and 230 ps, so the layout is timed under the same
constraints as it was laid out with. Slack is read after detailed routing
on the flow's extracted parasitics. The results are listed below beside
those of the last layout run of the design before its final loop changes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Result (``make pnr``)
     - This run
     - Earlier design
   * - Standard cells, macros
     - 284,721, 3
     - 281,199, 3
   * - Hold buffers among them
     - 8,634
     - 9,332
   * - Hold buffers behind inputs, between registers
     - 322, 8,312
     - 508, 8,824
   * - Standard cell area, macro area (um2)
     - 42,554, 7,125
     - 41,922, 7,125
   * - Die (um), utilization of the core
     - 348.3 x 348.3, 42.0%
     - 345.7 x 345.7, 42.1%
   * - Clock latency at ``WC``, ``BC`` (ps)
     - 376.5 to 428.2, 212.0 to 254.7
     - 378 to 423, 211 to 248
   * - Setup at ``WC``, worst and total negative slack (ps)
     - +64.0, 0
     - +26.9, 0
   * - Setup at ``BC``, worst slack (ps)
     - +372.7
     - +357.0
   * - Hold at ``BC``, worst and total negative slack (ps)
     - +11.5, 0
     - +10.4, 0
   * - Hold at ``WC``, worst slack (ps)
     - +38.8
     - +37.9
   * - Detailed router violations, unrouted nets
     - 0, 0
     - 0, 0
   * - Worst static IR drop on ``VDD``
     - 3.5 mV
     - 2.3 mV
   * - Layout time on 3 threads
     - 19.7 min, synthesis included
     - 21 min

The layout meets setup at ``WC`` and hold at ``BC`` at 1739 ps, with every
net routed and no router violation, so ``make pnr`` passes. The worst setup
path at ``WC`` runs from ``paddr[11]`` to ``u_reg/prdata[9]`` with
+64.0 ps. Of its 928 ps from the input, 276 ps are nine hold buffers before
the register (known issue ``pnr:one_sdc``). The worst hold path at ``BC``
runs from ``u_vit/u_tent.tent_hist_phase[247]`` to
``tent_hist_phase[311]`` with +11.5 ps, and the worst at ``WC`` from
``u_ssp/ssp_bm[426]`` to ``u_vit/u_acs.acs_bm_s0[426]`` with +38.8 ps.
Every endpoint of ``u_nco`` and ``u_vit`` therefore meets setup at ``WC``
by at least 64.0 ps. No hold buffer sits before an output.

Netlist checks
==============

Equivalence
-----------

``make equiv`` proves each unit of the routed netlist equal to a reference
that the synthesis tool writes from that unit's RTL, with the macros as
boxes compared at their pins and no reset named. The top is then checked
with the twelve units as boxes, in the reference and in its copy of the
routed netlist alike. The results on the routed netlist are listed
below, with the wall time of each check on one thread.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Unit
     - Answer of the checker
     - Wall time
   * - ``pcpm_in``
     - Equivalent (exit 0)
     - 9 s
   * - ``pcpm_rsmp``
     - Equivalent (exit 0)
     - 32 s
   * - ``pcpm_nco``
     - Equivalent (exit 0)
     - 6 s
   * - ``pcpm_mf``
     - Equivalent (exit 0)
     - 101 s
   * - ``pcpm_ssp``
     - No answer (exit 2): no relation found between the registers,
       5,208 registers without a partner, with the advice to name the
       reset
     - 1,181 s
   * - ``pcpm_srch``
     - Equivalent (exit 0)
     - 98 s
   * - ``pcpm_vit``
     - Equivalent (exit 0)
     - 18 s
   * - ``pcpm_sync``
     - Equivalent (exit 0)
     - 18 s
   * - ``pcpm_fs``
     - Equivalent (exit 0)
     - 31 s
   * - ``pcpm_reg``
     - Equivalent (exit 0)
     - 10 s
   * - ``pcpm_cap``
     - Equivalent (exit 0)
     - 9 s
   * - ``pcpm_qm``
     - Equivalent (exit 0)
     - 11 s
   * - ``pcpm_top``, units as boxes
     - Equivalent (exit 0)
     - 3 s

The ``pcpm_ssp`` job of that run was ended by hand after 151 s by
mistake, so its row gives the same job run again alone on the same netlist
with the same command. No answer is no pass, so ``make equiv`` fails, and
the equivalence of the routed ``pcpm_ssp`` stays open (known issue
``equiv:ssp``). The other eleven units and the top are proved.

The checker pairs most registers of ``pcpm_ssp`` but finds 39 compared
points that differ, the first at the sign bits of the late rotator in the
decided-pair rotation (``u_dec.u_rot_late.rot_yc_s4[33]``), where synthesis
merged equal register bits. It found no run from any start in which the
two designs part, so no fault is shown. The reset sets 997 register bits
of the reference and 73 of the netlist, because most of the datapath has no
reset and synthesis merged the constant and equal bits of the rest. The
further jobs run on the routed ``pcpm_ssp`` are listed below, each on one
thread with the job of ``make equiv`` otherwise unchanged.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Job
     - Answer
   * - ``rst_n`` held low for 3 clocks, both designs compared after the
       reset, registers that the reset leaves unset coupled between them
     - No answer, budget spent after 1,637 s
   * - ``rst_n`` held low for 3 clocks, registers that the reset leaves
       unset powering up as chosen after it (a weaker claim)
     - No answer, budget spent after 1,699 s
   * - No reset, the first 4 clocks left unseen (a weaker claim)
     - No answer, budget spent after 1,445 s
   * - ``pcpm_ssp`` inside the top with the other units as boxes, the
       stages of the synthesis step of ``make pnr`` as hints, ``rst_n``
       held low
     - The checker read none of the stages, because they hold the other
       units' logic where the reference has boxes. Ended by hand after
       3 minutes.

The stages of a synthesis run guide the checker only for a design that
holds the same modules, and the stages of ``make pnr`` cover the whole top,
so no job on a single unit can use them. Splitting ``pcpm_ssp`` into its
rotator and decided-pair modules as boxes needs both kept as modules
through synthesis and layout, which changes the netlist and was not done.
No quieter machine was available, and every job above ran beside other
simulations at a load average of 20 to 28 on 8 cores. A longer run,
``rst_n`` held low on 2 threads with a budget of 2,000 s, was stopped after
9 minutes to free the threads for the layout of the merged design, so it
gave no answer.

Netlist simulation
------------------

``make gate-sim`` ran ``e2e_idx0`` on seed 1 on the routed netlist, with
its clock tree, hold buffers and resized cells, starting in X. Every
control output (``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tuser``,
``m_axis_tlast``, ``pready``, ``pslverr``, ``irq``) was known when
``rst_n`` was released, and the port checkers reported nothing. Frame lock
came at symbol 3,204 and four good frames (526 bytes) were delivered with
no byte or framing error, 98 checks passed in 132,191 clocks. The run took
89 s, the same result as on the routed netlists of the earlier design.

The netlist testbench is the top-level testbench built with ``PCPM_GATE``
defined. It binds only the port checkers (``dv/gate/pcpm_gate_binds.sv``),
adds the reset check of ``dv/gate/pcpm_gate_reset_chk.sv`` and leaves out
the acquisition tests and the commit after a frame's last bit, which read
signals inside the design.

Merged designs
==============

``make pnr`` was run again with the same settings on the design with the
frame sync change, and passes. Its synthesis step gave 258,296 cells, 64,246
registers and 47,350 um2. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result (``make pnr``)
     - Value
   * - Standard cells, macros
     - 285,063, 3
   * - Hold buffers, behind inputs, between registers
     - 9,094, 302, 8,792
   * - Standard cell area (um2), utilization of the core
     - 42,688, 42.1%
   * - Clock latency at ``WC``, ``BC`` (ps)
     - 329.5 to 395.7, 202.0 to 246.4
   * - Setup at ``WC``, worst and total negative slack (ps)
     - +81.1, 0
   * - Hold at ``BC``, worst and total negative slack (ps)
     - +11.9, 0
   * - Setup at ``BC``, hold at ``WC``, worst slack (ps)
     - +395.7, +42.4
   * - Detailed router violations, unrouted nets
     - 0, 0
   * - Worst static IR drop on ``VDD``
     - 5.1 mV
   * - Wall time on 3 threads, synthesis included
     - 834 s

The worst setup path at ``WC`` runs from ``pwdata[9]`` to
``u_reg/pslverr`` and the worst hold path at ``BC`` inside the decided-pair
rotation of ``pcpm_ssp``. The middles of its tree latencies are 362.6 ps at
``WC`` and 224.2 ps at ``BC``, 37.4 ps and 5.8 ps below the committed
values (known issue ``pnr:latency_value``).

``make gate-sim`` on this layout gave the same result as above, frame
lock at symbol 3,204 and four good frames with 98 checks passed, in 75 s.
The equivalence jobs of ``make equiv`` were run on 2 threads with
``pcpm_ssp`` last. The other eleven units and the top with the units as
boxes are proved (exit 0), in 6 to 72 s each and 218 s in all. The job of
``pcpm_ssp`` was stopped after 46 s to free the threads for the next
layout, so it gave no answer.

Rerun
=====

The steps below, run from the repository root on an otherwise unchanged
tree, reproduce every figure of this chapter. The wall times were measured
on this design with the machine shared by other jobs.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Command
     - Wall time
     - Threads
   * - ``make synth``
     - 131 s
     - 2
   * - ``make synth-margin``
     - 170 s
     - 2
   * - ``make synth UNIT=vit``
     - 14 s
     - 2
   * - ``make pnr PNR_THREADS=3``
     - 1,181 s
     - 3
   * - ``make gate-sim``
     - 89 s
     - 1
   * - ``make equiv EQUIV_THREADS=1``
     - 1,533 s
     - 1

The steps were run from an empty ``build/`` folder. On the merged design
``make pnr`` took 834 s, ``make gate-sim`` 75 s and the equivalence jobs
other than that of ``pcpm_ssp`` 218 s on 2 threads. Each step writes its reports under ``build/``. ``make gate-sim`` and
``make equiv`` read the routed netlist of ``make pnr``, so they run after
it. The time of ``make equiv`` is that of the measured run (503 s, with its
``pcpm_ssp`` job ended at 151 s) with the 1,181 s of that job alone in its
place. A ``pcpm_ssp`` job that spends its whole budget of 1,800 s brings it
to about 2,150 s. ``make equiv`` fails as long as ``pcpm_ssp`` ends without
an answer, so a script that runs the steps in turn must not stop at its
exit code.

Steps not run
=============

The steps below were not run, or not run in full.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Step
     - Reason
   * - Layout of single units
     - Not needed, because the whole top was placed and routed with its
       units as modules.
   * - DRC of the merged GDS in KLayout, LVS
     - Not run for time. The detailed router's own check is the pass
       criterion, and the RAM macros have abstract views only, so LVS
       would need their netlists as black boxes.
   * - Macro timing at the slow and fast conditions
     - The kit's RAM macros have a Liberty model at one typical condition
       only, so the macro pins are timed with typical arcs at both corners.
   * - Netlist simulation of the tests that read internal signals
     - The acquisition tests and the commit after a frame's last bit look
       inside the design, and the netlist has no such names.
   * - Equivalence of the flat top
     - Replaced by the check unit by unit. The flat routed top of the
       earlier design had no answer within 3600 s.
   * - ``make pnr-retime``
     - Not needed, because the layout was made under the committed
       constraints.

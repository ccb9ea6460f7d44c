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
the layout of the whole top takes about 21 minutes on 3 threads. The tool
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
the third layout run. Before the tree is built the ideal clock carries
the ``WC`` latency, so that the port delays are timed against the same edge
as after it. The port delays are listed below.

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

Layout runs
-----------

Three layout runs were made on the design as it stands, each on the same
synthesized netlist of 253,966 cells, 63,293 registers and 46,628 um2
(``make pnr``). The first kept the units as modules but let the repairs
move logic over their ports, and was laid out with estimated latencies
(400 ps at ``WC``, 205 ps at ``BC``). Its tree gave 350 ps and 210 ps. The
second kept the units' ports and was laid out with these, and its tree
gave 390 ps and 230 ps. The third also kept the logic behind unread unit
outputs and is the layout of the committed settings. It was laid out with
390 ps and 230 ps, and its tree gave the committed 400 ps and 230 ps. Every
run was then timed again under the committed constraints (``make
pnr-retime``), and the table gives these figures where not stated
otherwise. Slack is read after detailed routing on the flow's extracted
parasitics.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Result
     - Run 1
     - Run 2
     - Run 3
   * - Standard cells, macros
     - 275,707, 3
     - 278,803, 3
     - 281,199, 3
   * - Hold buffers among them
     - 7,369
     - 9,405
     - 9,332
   * - Hold buffers behind inputs, between registers
     - 440, 6,929
     - 554, 8,851
     - 508, 8,824
   * - Standard cell area, macro area (um2)
     - 41,372, 7,125
     - 41,659, 7,125
     - 41,922, 7,125
   * - Die (um), utilization of the core
     - 344.4 x 344.4, 41.9%
     - 344.4 x 344.4, 42.1%
     - 345.7 x 345.7, 42.1%
   * - Clock latency at ``WC``, ``BC`` (ps)
     - 328 to 373, 193 to 228
     - 362 to 414, 214 to 246
     - 378 to 423, 211 to 248
   * - Setup at ``WC`` as laid out, worst (ps)
     - +20.0
     - +72.9
     - +36.9
   * - Setup at ``WC``, worst and total negative slack (ps)
     - +20.0, 0
     - +22.9, 0
     - +26.9, 0
   * - Setup at ``BC``, worst slack (ps)
     - +358.6
     - +359.0
     - +357.0
   * - Hold at ``BC``, worst and total negative slack (ps)
     - +10.8, 0
     - +11.6, 0
     - +10.4, 0
   * - Hold at ``WC``, worst slack (ps)
     - +46.3
     - +43.8
     - +37.9
   * - Detailed router violations, unrouted nets
     - 0, 0
     - 0, 0
     - 0, 0
   * - Worst static IR drop on ``VDD``
     - 3.3 mV
     - 2.8 mV
     - 2.3 mV
   * - Layout time on 3 threads
     - 21 min
     - 22 min
     - 21 min

Each run meets setup at ``WC`` and hold at ``BC`` in the same layout, at
1739 ps. The hold buffers of the earlier design, 60,000 to 82,000 a run,
came from the 87 ps minimum input delay against the clock insertion delay
and from 50 ps of hold uncertainty. With the port delays on the tree
latency and 20 ps for hold, about 500 buffers stay behind the inputs and
the rest sit between registers. No hold buffer sits before an output. A
chain of hold buffers counts as behind an input when it starts at an input
port or at the flow's buffer of that port.

The buffers behind the inputs answer the hold check at ``WC``, where the
minimum input delay still carries the ``BC`` latency, and they lie on the
paths that are the worst for setup. In the third run the worst setup path
at ``WC`` runs from ``pstrb[1]`` to ``u_reg.u_cfg.g_cfg[29].value_q[15]``
with +26.9 ps. Of its 947 ps from the input, 259 ps are nine hold buffers
behind the port buffer and 305 ps are eleven hold buffers before the
register. The read decode
from ``paddr[8]`` to ``u_reg.prdata[30]`` follows with +28.7 ps, and it was
the worst path of the first run (+20.0 ps from ``paddr[3]``). It meets
setup without a wait state, so the register block is unchanged. The worst
hold path at ``BC`` runs from ``u_sync.u_ctrl.ctrl_coarse_prod[12]`` to
``ctrl_coarse_word[25]`` with +10.4 ps.

Netlist checks
==============

Equivalence
-----------

``make equiv`` proves each unit of the routed netlist equal to a reference
that the synthesis tool writes from that unit's RTL, with the macros as
boxes compared at their pins and no reset named. The top is then checked
with the twelve units as boxes, in the reference and in its copy of the
routed netlist alike. The results of the third run are listed below, with the
wall time of each check on 2 threads.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Unit
     - Answer of the checker
     - Wall time
   * - ``pcpm_in``
     - Equivalent (exit 0)
     - 4 s
   * - ``pcpm_rsmp``
     - Equivalent (exit 0)
     - 21 s
   * - ``pcpm_nco``
     - Equivalent (exit 0)
     - 5 s
   * - ``pcpm_mf``
     - Equivalent (exit 0)
     - 60 s
   * - ``pcpm_ssp``
     - No answer (exit 2): no relation found between the registers,
       5,208 registers without a partner, with the advice to name the
       reset
     - 1,137 s
   * - ``pcpm_srch``
     - Equivalent (exit 0)
     - 77 s
   * - ``pcpm_vit``
     - Equivalent (exit 0)
     - 18 s
   * - ``pcpm_sync``
     - Equivalent (exit 0)
     - 22 s
   * - ``pcpm_fs``
     - Equivalent (exit 0)
     - 21 s
   * - ``pcpm_reg``
     - Equivalent (exit 0)
     - 8 s
   * - ``pcpm_cap``
     - Equivalent (exit 0)
     - 5 s
   * - ``pcpm_qm``
     - Equivalent (exit 0)
     - 18 s
   * - ``pcpm_top``, units as boxes
     - Equivalent (exit 0)
     - 2 s

No answer is no pass, so ``make equiv`` fails on the third run, and the
equivalence of ``pcpm_ssp`` is open (known issue ``equiv:ssp``). The other
eleven units and the top are proved. Two reruns of ``pcpm_ssp`` alone with
``rst_n`` held low for three clocks also ended without an answer, the
budget of 1,800 s spent, one with the stages of a synthesis of
``pcpm_ssp`` alone as hints and one without.

In the first run the repairs had given every unit new ports and left
outputs of its RTL undriven, so the checker refused each unit. In the
second run the ports were kept, and eight units were proved. The checker
refused ``pcpm_mf``, ``pcpm_ssp``, ``pcpm_reg``, ``pcpm_qm`` and the top,
because the floorplan step had removed the drivers of unit outputs that
nothing reads (for example ``mf_dec_sym_id``, ``ssp_yl_im`` and the low
word of ``qm_pn_bits_snap``). The third run keeps them, at the cost of the
logic behind 151 output bits that no other unit reads.

Netlist simulation
------------------

``make gate-sim`` ran ``e2e_idx0`` on seed 1 on the routed netlist of each
run, with its clock tree, hold buffers and resized cells. Each netlist
starts in X. Every control output (``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tuser``, ``m_axis_tlast``, ``pready``, ``pslverr``, ``irq``) was
known when ``rst_n`` was released. The port checkers of the RTL testbench,
which flag any unknown output value out of reset, reported nothing. The
results of the runs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Netlist
     - Result
   * - Run 1
     - Frame lock at symbol 3,204, four good frames (526 bytes), no byte or
       framing error, 98 checks passed in 132,191 clocks (3 min 43 s)
   * - Run 2
     - The same, in 3 min 28 s
   * - Run 3
     - The same, in 1 min 18 s

The netlist testbench is the top-level testbench built with ``PCPM_GATE``
defined. It binds only the port checkers (``dv/gate/pcpm_gate_binds.sv``),
adds the reset check of ``dv/gate/pcpm_gate_reset_chk.sv`` and leaves out
the acquisition tests and the commit after a frame's last bit, which read
signals inside the design.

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
   * - A layout run under the committed latency values
     - The third run was laid out with 390 ps at ``WC`` and timed again
       under the committed 400 ps that its own tree gave.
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

========
Sign-off
========

.. sectnum::
   :depth: 2

Flow
====

The sign-off flow takes the top from RTL to a routed layout on ASAP7 and
checks the netlists that it produces. The units below the top stay modules
of their own through synthesis and layout, and synthesis keeps every
register of the RTL, so that each routed unit can be proved equal to its
RTL. The flow runs outside the per-landing CI. The tool commands are in
``tools/`` and the layout settings in ``syn/pnr/``.

The flow is the three make targets below, run in this order from an empty
``build/`` folder. ``make gate-sim`` and ``make equiv`` read the routed
netlist of ``make pnr``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Steps
   * - ``make pnr``
     - synthesis of the top at the slow corner with a stages folder, the
       units kept as modules and every register kept, the stock OpenROAD
       flow from floorplan to GDS on that netlist at both corners (3
       threads, ``PNR_THREADS``), then ``scripts/pnr_report.py`` on the
       flow's reports
   * - ``make equiv``
     - equivalence of each unit of the routed netlist with a reference
       written from its RTL, then of the top with the units as boxes, the
       RAM macros compared at their pins, one job at a time on one thread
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
failed`` and the reset release was seen. ``make pnr-retime`` times a routed
layout again under the current constraints, with the same report.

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
     - ``WC`` (slow, 0.63 V, 100 C) and ``BC`` (fast, 0.77 V, 25 C), each
       checked for setup and hold
   * - Clock
     - 1739 ps at both corners, 50 ps uncertainty for setup and 50 ps for
       hold
   * - Hierarchy
     - ``pcpm_in``, ``pcpm_rsmp``, ``pcpm_nco``, ``pcpm_mf``, ``pcpm_ssp``,
       ``pcpm_srch``, ``pcpm_vit``, ``pcpm_sync``, ``pcpm_fs``,
       ``pcpm_reg``, ``pcpm_cap`` and ``pcpm_qm`` kept as modules with the
       ports of their RTL (``SYNTH_HIERARCHICAL``,
       ``OPENROAD_HIERARCHICAL``)
   * - Registers
     - every register of the RTL kept by synthesis, constant and equal ones
       included (``SYNTH_KEEP_REGISTERS``)
   * - Core utilization, placement density
     - 40%, 0.55
   * - RAM macros
     - two ``fakeram7_2048x39`` (capture memory) and one
       ``fakeram7_256x32`` (traceback memory), halo 2 um
   * - Routing layers
     - M2 to M7, the platform's default
   * - Repair margins before detailed routing
     - 40 ps for setup, 30 ps for hold, above the uncertainties
   * - Hold repair buffer cap
     - 60% of the cells, after the clock tree and after global routing

The macros are placed by the flow's macro placer. Their Liberty models are
read at both corners, because the kit has them at one condition only, so
the macro pins are timed with the same arcs at ``WC`` and ``BC``.

Every stage that changes the netlist keeps the units' ports, so new
buffers, clock tree cells and rebuilt logic stay on one side of a port.
The floorplan step removes logic whose outputs nothing reads, which would
take the logic behind unit outputs that the top leaves unread (for example
the low word of the PN bit snapshot). The drivers of these outputs are
marked to be kept during the floorplan step only, so every routed unit
keeps each port of its RTL.

Constraints
-----------

The constraints of the layout are ``syn/pnr/pcpm_top.sdc``, one file for
both corners in which no value depends on the corner.

The APB and AXI4-Stream ports are driven and read by flops of the same
clock tree in the SoC, so their clock arrives with the insertion latency of
the tree at the corner being timed. Every port delay is therefore timed
from the arrival of the clock at the clock pin of the APB ready register
of ``pcpm_reg``, a flop of that tree beside the ports (``-reference_pin``).
After the tree is built this arrival is that of the routed tree at each
corner, late for setup checks and early for hold checks; before it the
clock is ideal and the port paths are timed against the same edge as the
registers. The port delays are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - Delay
     - Rule
     - Value after the reference arrival
   * - Input, maximum
     - 40% of the period for the SoC's logic after its flop
     - 695.6 ps
   * - Input, minimum
     - the clock to output of the smallest flop at the fast corner
       (``DFFHQNx1``), the earliest at either corner
     - 34 ps
   * - Output, maximum
     - 40% of the period for the SoC's logic before its flop
     - 695.6 ps
   * - Output, minimum
     - capture at the flop's clock arrival
     - 0 ps

Each input is driven by a ``BUFx2`` with a slew of 28 ps at its input, the
output of a ``DFFHQNx1`` of the SoC at 0.72 fF at the slow corner, and the
clock port takes the same slew. Each output carries 4.1 fF: 20 um of wire
at the platform's mean signal wire capacitance (0.173 fF/um) and the D pin
of a ``DFFHQNx1`` (0.62 fF). The synthesis constraints take the same drive
and load.

The clock keeps 50 ps of uncertainty for setup and 50 ps for hold. Jitter
does not act between a launch and a capture on the same edge, but on-chip
variation does, on the launch and capture branches of the tree and on the
data path, and the kit's tables carry no variation of their own. The hold
repair of the layout aims 30 ps above this margin. The timing exceptions
are listed below. No other exception, margin or target is eased.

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
     - The two synchronized resets drive the clear or preset pins of
       18,108 flops unbuffered until the resize step buffers them, and
       ``rst_n`` drives the 4 flops of the synchronizer. Every flop with an
       asynchronous reset is a ``DFFASRHQNx1``, whose unused clear or
       preset pin is tied high, and the exception matches both pins, so it
       holds 36,224 pins for 18,112 flops. Their recovery and removal
       checks would otherwise dominate the floorplan and placement
       repairs. The exception is taken off by ``syn/pnr/reset_timing.tcl``
       before the resize, detailed placement, post-placement repair and
       clock tree steps, because each of them reloads the floorplan's
       constraints, so these pins are timed in every routed figure.

Results
=======

The design laid out is the RTL of commit ``4172b0e``, the final RTL of
this version. The figures of this chapter were taken on it, with the
settings and constraints above, from one run of ``make pnr`` with
``PNR_THREADS=4``, then ``make equiv`` and ``make gate-sim``, and from one
run each of ``make synth`` and ``make synth-margin``, all with
``BUILD=build/so``. The commands ran one at a time on cores 0 to 3 while
trial simulations ran on 3 other cores, with a load average of 6 to 8 on
8 cores. Wall times below were measured under this load.

Synthesis
---------

The synthesis step of ``make pnr`` keeps the units as modules and every
register, and the flat ``make synth`` and ``make synth-margin`` build the
same RTL without either. Their results at the slow corner are listed
below. The estimate of the layout counts wires, the clock tree and port
buffers.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 24

   * - Run
     - Cells
     - Registers
     - Area (um2)
     - Estimated slack (ps)
   * - ``make pnr``, synthesis step, 1739 ps
     - 303,582
     - 75,294
     - 54,637
     - -2
   * - ``make synth``, 1739 ps
     - 280,557
     - 68,741
     - 51,007
     - +6
   * - ``make synth-margin``, 1565 ps
     - 283,019
     - 68,741
     - 51,301
     - +13

The estimate for the synthesis step of ``make pnr`` misses the period by
2 ps (0.1%), which is well inside the spread between the estimate and a
routed layout. The routed layout meets setup at both corners.

Layout
------

Slack is read after detailed routing on the flow's extracted parasitics,
with the clear and preset pins timed. The timing results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Result (``make pnr``)
     - ``WC``
     - ``BC``
   * - Setup, worst and total negative slack (ps)
     - +50.8, 0
     - +550.8, 0
   * - Hold, worst and total negative slack (ps)
     - +69.4, 0
     - +4.8, 0
   * - Clock arrival at the register clock pins (ps)
     - 386.3 to 442.1
     - 223.3 to 264.2
   * - Port paths, setup from inputs, to outputs (ps)
     - +87.7, +371.1
     - +550.8, +708.5
   * - Port paths, hold from inputs, to outputs (ps)
     - +72.4, +105.7
     - +26.8, +28.5

The size of the layout is listed below.

.. list-table::
   :header-rows: 1
   :widths: 52 48

   * - Result (``make pnr``)
     - Value
   * - Standard cells, macros
     - 470,934, 3
   * - Hold buffers among them, behind inputs, before outputs
     - 140,289, 23, 4
   * - Standard cell area, macro area (um2)
     - 62,299, 7,125
   * - Die (um), utilization of the core
     - 373.8 x 373.8, 50.8%
   * - Detailed router violations, unrouted nets
     - 0, 0 (492,415 nets routed)

Every net is routed with no router violation, and setup and hold are met
at both corners, so ``make pnr`` passes. The worst ``WC`` setup path ends
on bit 34 of an adder in a rotator of ``u_ssp``
(``g_rot[1].u_rot.rot_xc_ab_s3[34]``). There a short path and the long
carry chain meet at the sum output of the last full adder, so a hold
buffer there also costs ``WC`` setup (``pnr:hold_setup_conflict``). The
hold repair after the clock tree took back the buffers of nine
endpoints, because setup repair could not win back the slack they took,
and left six endpoints below zero at ``BC`` (worst -20.5 ps at
``u_dec.u_rot_on.rot_ys_b_s2[34]``). The repair after global routing
brought every endpoint above zero but not to its 30 ps target (+28.6 ps
estimated). After detailed routing the smallest ``BC`` hold slack is
+4.8 ps, from ``u_cap/cap_wr_pend_data[14]`` to the write data pin
``wd_in[14]`` of the lower capture RAM (``u_cap/u_ram_lo``), whose model
asks 50 ps of hold time at both corners.

Most of the hold buffers are needed by the 50 ps margin itself. Before
the repair after the clock tree, 29,376 endpoints missed hold (``BC``
worst -44.8 ps), and that repair inserted 137,607 buffers. The repair
after global routing inserted 2,702 more in six rounds. The hold repair
stops with an error if it reaches its cap of 60% of the cells, and this
layout used 30%.

The stage times of the flow are listed below. They were measured on 4
threads under the load given in section 3. The synthesis time runs from
the start of ``make pnr`` to the last output file of synthesis.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Stage (``make pnr``)
     - Wall time (s)
   * - Synthesis with a stages folder
     - 112
   * - Netlist read into the flow
     - 2
   * - Floorplan, macro placement, taps and power grid
     - 22
   * - Global placement, resizing and detailed placement
     - 76
   * - Clock tree and hold repair
     - 142
   * - Global routing and hold repair
     - 127
   * - Detailed routing
     - 44
   * - Fill, GDS merge and reports
     - 67
   * - Flow stages in all, synthesis excluded
     - 480
   * - ``make pnr`` from start to end
     - 633

Netlist checks
==============

Equivalence
-----------

``make equiv`` proves each unit of the routed netlist equal to a reference
that the synthesis tool writes from that unit's RTL, with the macros as
boxes compared at their pins and no reset named. The top is then checked
with the twelve units as boxes, in the reference and in its copy of the
routed netlist alike. Registers are free, not paired one to one, and each
design may power up in any state. The results on the routed netlist are
listed below, with the wall time of each check on one thread.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Unit
     - Answer of the checker
     - Wall time
   * - ``pcpm_in``
     - Equivalent (exit 0)
     - 4 s
   * - ``pcpm_rsmp``
     - Equivalent (exit 0)
     - 14 s
   * - ``pcpm_nco``
     - Equivalent (exit 0)
     - 3 s
   * - ``pcpm_mf``
     - Equivalent (exit 0)
     - 36 s
   * - ``pcpm_ssp``
     - Equivalent (exit 0)
     - 18 s
   * - ``pcpm_srch``
     - Equivalent (exit 0)
     - 32 s
   * - ``pcpm_vit``
     - Equivalent (exit 0)
     - 8 s
   * - ``pcpm_sync``
     - Equivalent (exit 0)
     - 24 s
   * - ``pcpm_fs``
     - Equivalent (exit 0)
     - 6 s
   * - ``pcpm_reg``
     - Equivalent (exit 0)
     - 5 s
   * - ``pcpm_cap``
     - Equivalent (exit 0)
     - 4 s
   * - ``pcpm_qm``
     - Equivalent (exit 0)
     - 5 s
   * - ``pcpm_top``, units as boxes
     - Equivalent (exit 0)
     - 1 s

Every unit and the top are proved, so ``make equiv`` passes. The checker
finds the partner of each register by its name because synthesis keeps
every register of the RTL. Where synthesis merges equal and constant
register bits, the job of ``pcpm_ssp`` ends without an answer.

Netlist simulation
------------------

``make gate-sim`` ran ``e2e_idx0`` on seed 1 on the routed netlist, with
its clock tree, hold buffers and resized cells, starting in X. Every
control output (``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tuser``,
``m_axis_tlast``, ``pready``, ``pslverr``, ``irq``) was known when
``rst_n`` was released, and the port checkers reported nothing. Frame lock
came at symbol 2,243 and four good frames (522 bytes) were delivered with
no byte or framing error; 85 checks passed in 106,165 clocks, so ``make
gate-sim`` passes.

The netlist testbench is the top-level testbench built with ``PCPM_GATE``
defined. It binds only the port checkers (``dv/gate/pcpm_gate_binds.sv``),
adds the reset check of ``dv/gate/pcpm_gate_reset_chk.sv`` and leaves out
the acquisition tests, the acquisition trace and the commit after a frame's
last bit, which read signals inside the design.

Rerun
=====

The steps below, run from the repository root on an otherwise unchanged
tree and an empty ``build/`` folder, reproduce every figure of this
chapter. The wall times were measured on the RTL of ``4172b0e`` under the
load given in section 3, one command at a time in the order of the table.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Command
     - Wall time
     - Threads
   * - ``make pnr PNR_THREADS=4``
     - 633 s, of which synthesis 112 s
     - 4 (synthesis 2)
   * - ``make equiv``
     - 160 s
     - 1, one job at a time
   * - ``make gate-sim``
     - 38 s
     - 1
   * - ``make synth``
     - 85 s
     - 2
   * - ``make synth-margin``
     - 87 s
     - 2

Each step writes its reports under ``build/``. ``make gate-sim`` and
``make equiv`` read the routed netlist of ``make pnr``, so they run after
it. The port path figures come from the report of ``make pnr``.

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
     - Replaced by the check unit by unit.
   * - ``make pnr-retime`` on this layout
     - Not run on the layout of ``4172b0e``. No figure of this chapter
       depends on it.
   * - ``make synth UNIT=vit``
     - Not part of the sign-off flow and not run on this design.

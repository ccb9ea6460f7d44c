========
Sign-off
========

.. sectnum::
   :depth: 2

Flow
====

The sign-off flow takes the top from RTL to a routed layout on ASAP7 and
checks the netlists that it produces. It runs outside the per-landing CI,
because the layout of the whole top takes about 45 minutes on 4 threads. The tool commands
are in ``tools/`` and the layout settings in ``syn/pnr/``.

The flow is run by the make targets below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Steps
   * - ``make pnr``
     - synthesis of the top at the slow corner with a stages folder, the stock
       OpenROAD flow from floorplan to GDS on that netlist, then
       ``scripts/pnr_report.py`` on the flow's reports
   * - ``make equiv``
     - equivalence of the routed netlist with the reference that the
       synthesis step of ``make pnr`` writes from the RTL, the RAM macros
       compared at their pins
   * - ``make gate-sim``
     - one top-level test (``GATE_TEST``, by default ``e2e_idx0``) on the
       synthesized netlist with the kit's RVT cell models, in four states
       from X and without specify blocks

``make pnr`` fails when a report is missing or holds a line that the script
cannot read, on negative setup or hold slack at either corner, on any
violation in the detailed router's report, on any unrouted net and when the
layout does not hold exactly three macros. ``make equiv`` passes only on
the checker's exit code 0. ``make gate-sim`` passes when the simulator exits
0, the log closes with ``N passed, 0 failed`` and the reset release was
seen.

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
     - 1739 ps at both corners, 50 ps uncertainty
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

Constraints
-----------

Every data input has a maximum input delay of 40% and a minimum of 5% of
the period, and every output a maximum output delay of 40% and a minimum of
0%, as for synthesis. The timing exceptions are listed below.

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

Layout
------

The whole top was placed and routed, so no unit was laid out on its own.
The figures below were taken by ``make pnr`` on the design as it stands, in
three runs on the same synthesized netlist: with the repairs aiming at zero
slack, with repair margins of 40 ps for setup and 5 ps for hold, and with
the margins of the committed ``config.mk`` (40 ps and 15 ps). Slack is read
after detailed routing on the flow's extracted parasitics
(``syn/pnr/signoff_report.tcl``). The synthesis step gave 248,406 cells,
62,848 registers and 45,917 um2, as ``make synth`` does.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Result
     - Margins 0 and 0
     - Margins 40 and 5 ps
     - Margins 40 and 15 ps
   * - Standard cells, macros
     - 325,440, 3
     - 331,890, 3
     - 347,610, 3
   * - Hold buffers among them (about)
     - 59,500
     - 66,300
     - 81,800
   * - Standard cell area, macro area (um2)
     - 45,091, 7,125
     - 45,682, 7,125
     - 47,423, 7,125
   * - Utilization of the core (343.1 x 343.1 um die)
     - 45.5%
     - 46.0%
     - 47.5%
   * - Setup at ``WC``, worst and total negative slack (ps)
     - -13.4, -25.8
     - +13.9, 0
     - -5.1, -8.1
   * - Setup at ``BC``, worst slack (ps)
     - +544.7
     - +555.7
     - +551.8
   * - Hold at ``BC``, worst and total negative slack (ps)
     - -1.7, -1.7
     - -2.4, -7.4
     - +3.0, 0
   * - Hold at ``WC``, worst slack (ps)
     - +44.3
     - +40.8
     - +54.8
   * - Detailed router violations
     - 0
     - 0
     - 0
   * - Unrouted nets (of 342,488, 348,929, 364,649 routed)
     - 0
     - 0
     - 0
   * - Worst static IR drop on ``VDD``
     - 2.3 mV
     - 2.8 mV
     - 3.1 mV

The five endpoints that missed setup at ``WC`` in the first run were
``u_reg.prdata[0]`` and ``u_reg.prdata[2]`` (-13.4 and -10.0 ps, from
``paddr``) and three bits of the PN tester's snapshot registers (-1.4 ps
and less), whose load enable is decoded from ``paddr`` in the same cycle.
Both start at an APB input, whose minimum input delay of 87 ps lies far
below the clock's insertion delay at the capture flops (about 205 ps at
``BC``). The hold repair therefore adds about 300 ps (at ``WC``) of buffers
in front of the flops, which the longest decode path also passes. The read
data cannot be registered one clock later without a wait state, which the
interface specification rules out, so these paths were not pipelined.
The two hold misses at ``BC`` (-1.7 and -0.02 ps, in the matched filter and
the search unit) come from the gap between the estimated and the extracted
wires. The repair margins of the second run met setup, and its remaining
hold misses at ``BC`` are register-to-register paths with one hold buffer
(worst ``u_ssp.u_dec.dec_on_im_sb[4]`` to ``dec_on_im_sc[4]``, -2.4 ps),
again from that gap, which reached 8 ps. The third run, with the committed
margins, met hold at both corners, but its added hold buffers put the read
decode back over the limit: the worst path runs from ``paddr[4]`` to
``u_reg.prdata[0]`` with -5.1 ps at ``WC``. No run therefore passes
``make pnr``. The closure stopped after these two attempts, and the issue
is listed in ``dv/known_issues.txt`` (``pnr:input_hold``,
``pnr:timing``).

Netlist checks
==============

Equivalence
-----------

``make equiv`` checks the routed netlist of the whole top against the
reference that the synthesis step writes from the RTL, with the macros as
boxes compared at their pins, the stages folder of that synthesis as hints
and the chip reset held low for the first three clocks. The results are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Check
     - Budget
     - Answer
   * - Routed netlist of the first layout run, no reset named
     - 3600 s
     - no answer (exit 2), no relation between the registers found
   * - The same netlist, ``rst_n`` low for three clocks
     - 1800 s
     - no answer (exit 2), wall budget spent

No answer is no pass, so the equivalence of the routed netlist is open. No
unit was checked on its own, because the flat routed netlist has no unit
boundaries, and the netlists of the later layout runs were not checked. The netlists of ``pcpm_in``, ``pcpm_reg`` and ``pcpm_cap``
had earlier been proved equal to their RTL after synthesis alone
(``tools/README.rst``, section 4).

Netlist simulation
------------------

``make gate-sim`` ran ``e2e_idx0`` on seed 1 on the synthesized netlist.
The netlist starts in X. Every control output (``s_axis_tready``,
``m_axis_tvalid``, ``m_axis_tuser``, ``m_axis_tlast``, ``pready``,
``pslverr``, ``irq``) was known when ``rst_n`` was released. The four ports
of the interface's reset table were low from the second clock of the reset
on. The port checkers of the RTL testbench, which flag any unknown output
value out of reset, reported nothing. The cold start reached frame lock at
symbol 3,204 and delivered four good frames (526 bytes) with no byte or
framing error, and 98 checks passed in 132,191 clocks (about 9 minutes on a
loaded machine).

The same test was also run on the routed netlist of the first layout run
(``make gate-sim GATE_NETLIST=.../6_final.v``), with its clock tree, hold
buffers and resized cells. It gave the same result: frame lock at symbol
3,204, four good frames, 98 checks passed and no unknown output.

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
     - Not needed, because the whole top was placed and routed.
   * - DRC of the merged GDS in KLayout, LVS
     - Not run for time. The detailed router's own check is the pass
       criterion, and the RAM macros have abstract views only, so LVS
       would need their netlists as black boxes.
   * - Macro timing at the slow and fast conditions
     - The kit's RAM macros have a Liberty model at one typical condition
       only, so the macro pins are timed with typical arcs at both corners.
   * - Netlist simulation of the tests that read internal signals
     - The acquisition tests and the commit after a frame's last bit look
       inside the design, and the flattened netlist has no such names.
   * - Equivalence of the synthesized netlist of the whole top
     - Started and stopped after about 30 minutes without an answer, to
       free the machine for the check of the routed netlist.

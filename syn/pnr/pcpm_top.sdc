# ============================================================================
# pcpm_top.sdc : layout constraints, 575 MHz clock and port delays
# ============================================================================
# ASAP7 times are in picoseconds. The same file serves both corners.

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Uncertainty
# Hold takes less than setup because jitter does not act between a launch and
# a capture on the same edge, and the skew of the routed tree is computed.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# ----------------------------------------------------------------------------
# Clock tree latency
# ----------------------------------------------------------------------------
# Insertion delay from the clock port to the flops, as the routed tree shows
# it at each corner: the middle of the earliest and latest arrival at a
# register clock pin (WC 378 to 423 ps, BC 211 to 248 ps). The SoC drives the
# APB and AXI4-Stream inputs from flops of the same tree and captures the
# outputs in such flops. The clock to output is that of the smallest flop
# at the fast corner.
set tree_latency_wc 400
set tree_latency_bc 230
set clock_to_output_bc 34

# Before the tree is built the clock is ideal. It carries the slow-corner
# latency so that the port delays below are timed against the same edge as
# after the tree. A propagated clock ignores this value.
set_clock_latency $tree_latency_wc [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, separate minimum and maximum
# ----------------------------------------------------------------------------
set data_inputs [list s_axis_tvalid s_axis_tdata* m_axis_tready \
                      psel penable pwrite paddr* pwdata* pstrb* pprot*]
set data_outputs [list s_axis_tready m_axis_tvalid m_axis_tdata* m_axis_tuser \
                       m_axis_tlast prdata* pready pslverr irq]

# Inputs launch at the tree latency of the driving flop. The maximum keeps
# 40% of the period on top of it, the minimum adds the flop's clock to output.
# One file serves both corners, so the minimum carries the fast latency at the
# slow corner too.
set input_delay_max  [expr {0.40 * $clock_period + $tree_latency_wc}]
set input_delay_min  [expr {$tree_latency_bc + $clock_to_output_bc}]

# Outputs are captured at the tree latency of the receiving flop
set output_delay_max [expr {0.40 * $clock_period - $tree_latency_wc}]
set output_delay_min [expr {-$tree_latency_bc}]

set_input_delay  -max $input_delay_max  -clock clk [get_ports $data_inputs]
set_input_delay  -min $input_delay_min  -clock clk [get_ports $data_inputs]
set_output_delay -max $output_delay_max -clock clk [get_ports $data_outputs]
set_output_delay -min $output_delay_min -clock clk [get_ports $data_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# rst_n asserts asynchronously and is released through the two-flop
# synchronizers (interface, section 3), so no path from the port is timed.
set_false_path -from [get_ports rst_n]

# The synchronized resets reach every flop unbuffered until the resize step
# buffers them, and their recovery and removal checks would swamp the
# repairs before it. The clear and preset pins are therefore left out here,
# and reset_timing.tcl takes this exception off again before the resize step.
set reset_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# ============================================================================
# pcpm_top.sdc : layout constraints, 575 MHz clock and port delays
# ============================================================================
# ASAP7 times are in picoseconds. The same file serves both corners.

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, separate minimum and maximum
# ----------------------------------------------------------------------------
set data_inputs [list s_axis_tvalid s_axis_tdata* m_axis_tready \
                      psel penable pwrite paddr* pwdata* pstrb* pprot*]
set data_outputs [list s_axis_tready m_axis_tvalid m_axis_tdata* m_axis_tuser \
                       m_axis_tlast prdata* pready pslverr irq]

set_input_delay  -max [expr {0.40 * $clock_period}] -clock clk [get_ports $data_inputs]
set_input_delay  -min [expr {0.05 * $clock_period}] -clock clk [get_ports $data_inputs]
set_output_delay -max [expr {0.40 * $clock_period}] -clock clk [get_ports $data_outputs]
set_output_delay -min [expr {0.00 * $clock_period}] -clock clk [get_ports $data_outputs]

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

# ============================================================================
# pcpm_top.sdc : layout constraints, 575 MHz clock and port delays
# ============================================================================
# ASAP7 times are in picoseconds and loads in femtofarads. The file serves
# both corners: every value that differs between them is taken from the
# layout at each corner, not written here.

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Uncertainty
# ----------------------------------------------------------------------------
# Setup keeps 50 ps for jitter and on-chip variation. Hold takes the same
# 50 ps: jitter does not act between a launch and a capture on the same
# edge, but on-chip variation does, on the launch and capture branches of
# the tree and on the data path alike, and the kit's tables carry no
# variation of their own. The margin holds before and after the tree.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, on the tree latency of each corner
# ----------------------------------------------------------------------------
# The SoC drives the APB and AXI4-Stream inputs from flops of the same clock
# tree and captures the outputs in such flops. Their clock therefore arrives
# with the insertion latency of the tree at each corner. Every port delay is
# timed from the arrival of the clock at the clock pin of the APB ready
# register (u_reg), which stands for a flop of that tree beside the ports:
# after the tree the arrival is that of the routed tree at the corner being
# timed, early for hold and late for setup, and before it the ideal clock.
set data_inputs [list s_axis_tvalid s_axis_tdata* m_axis_tready \
                      psel penable pwrite paddr* pwdata* pstrb* pprot*]
set data_outputs [list s_axis_tready m_axis_tvalid m_axis_tdata* m_axis_tuser \
                       m_axis_tlast prdata* pready pslverr irq]

set port_clock_pin [get_pins -quiet {u_reg/pready$_DFF*/CLK}]
if {[llength $port_clock_pin] != 1} {
  error "pcpm_top.sdc: no clock pin of the APB ready register"
}

# Inputs: the maximum keeps 40% of the period for the SoC's logic after its
# flop, the minimum the clock to output of the smallest flop at the fast
# corner (DFFHQNx1, 34 ps), which is the earliest at either corner.
set clock_to_output_min 34
set input_delay_max     [expr {0.40 * $clock_period}]
set input_delay_min     $clock_to_output_min

# Outputs: the maximum keeps 40% of the period for the SoC's logic before
# its flop, the minimum is the capture at the flop's clock arrival.
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min 0

set_input_delay  -max $input_delay_max  -clock clk -reference_pin $port_clock_pin \
  [get_ports $data_inputs]
set_input_delay  -min $input_delay_min  -clock clk -reference_pin $port_clock_pin \
  [get_ports $data_inputs]
set_output_delay -max $output_delay_max -clock clk -reference_pin $port_clock_pin \
  [get_ports $data_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $port_clock_pin \
  [get_ports $data_outputs]

# ----------------------------------------------------------------------------
# Drive and load of the ports
# ----------------------------------------------------------------------------
# A flop of the SoC drives each input through a BUFx2 beside the port, the
# flop's output reaching the buffer with 28 ps of slew (DFFHQNx1 at 0.72 fF,
# slow corner). Each output drives 20 um of wire at the platform's mean
# signal wire capacitance (0.173 fF/um) to the D pin of a DFFHQNx1
# (0.62 fF) of the SoC: 4.1 fF. The clock arrives from the SoC's tree with
# the same slew.
set port_driver     BUFx2_ASAP7_75t_R
set port_input_slew 28
set port_load       4.1

set_driving_cell -lib_cell $port_driver -pin Y \
  -input_transition_rise $port_input_slew -input_transition_fall $port_input_slew \
  [get_ports [concat $data_inputs rst_n]]
set_input_transition $port_input_slew [get_ports clk]
set_load $port_load [get_ports $data_outputs]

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

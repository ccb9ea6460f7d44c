# ============================================================================
# pcpm_top.sdc : 575 MHz clock and port delays
# ============================================================================
# ASAP7 times are in picoseconds.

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

# The reset input goes straight into the two reset synchronizers and is
# released synchronously, so only data pins are timed before placement
set_false_path -from [get_ports rst_n]

# ============================================================================
# pcpm_unit.sdc : 575 MHz clock and port budgets for one unit
# ============================================================================
# ASAP7 times are in picoseconds.

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, separate minimum and maximum
# ----------------------------------------------------------------------------
# Units talk to each other inside the top, so each side of a port gets
# 30 percent of the period and the wire between them the rest.
set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay  -max [expr {0.30 * $clock_period}] -clock clk $unit_inputs
set_input_delay  -min [expr {0.05 * $clock_period}] -clock clk $unit_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk $unit_outputs
set_output_delay -min [expr {0.00 * $clock_period}] -clock clk $unit_outputs

# Resets come from the top-level synchronizers and are buffered in layout,
# so only data pins are timed here
set_false_path -from [get_ports -quiet {rst_n chip_rst_n dp_rst_n}]

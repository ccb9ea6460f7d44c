# ============================================================================
# reset_timing.tcl : time the clear and preset pins from here on
# ============================================================================

set reset_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
puts "reset_timing: recovery and removal of [llength $reset_pins] pins timed"

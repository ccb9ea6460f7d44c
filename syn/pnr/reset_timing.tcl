# ============================================================================
# reset_timing.tcl : time the clear and preset pins from here on
# ============================================================================

# Unit ports kept
source [file join [file dirname [info script]] module_ports.tcl]

set reset_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
puts "reset_timing: recovery and removal of [llength $reset_pins] pins timed"

# ============================================================================
# reset_timing.tcl : time the clear and preset pins from here on
# ============================================================================

# Unit ports kept, by the router's hook of every stage
if {[info exists ::env(PNR_PORTS_HOOK)] && $::env(PNR_PORTS_HOOK) ne ""} {
  source $::env(PNR_PORTS_HOOK)
}

set reset_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
puts "reset_timing: recovery and removal of [llength $reset_pins] pins timed"

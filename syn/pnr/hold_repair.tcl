# ============================================================================
# hold_repair.tcl : buffer cap of the flow's timing repair
# ============================================================================

# Unit ports kept, by the router's hook of every stage
if {[info exists ::env(PNR_PORTS_HOOK)] && $::env(PNR_PORTS_HOOK) ne ""} {
  source $::env(PNR_PORTS_HOOK)
}

# ----------------------------------------------------------------------------
# Hold slack around the repair
# ----------------------------------------------------------------------------
proc ::hold_repair_report {when} {
  foreach corner $::env(CORNERS) {
    puts [format "hold_repair: %s %s hold worst %.1f total %.1f" $when $corner \
      [sta::worst_slack -corner $corner -min] \
      [sta::total_negative_slack -corner $corner -min]]
  }
  puts "hold_repair: $when hold violations [sta::endpoint_violation_count min]"
}

# ----------------------------------------------------------------------------
# Buffer cap
# ----------------------------------------------------------------------------
# The flow's repair call takes no buffer cap, and at the default of 20% of
# the cells the hold repair stops short under 50 ps of hold uncertainty. The
# flow's helper is therefore wrapped once per stage and given
# HOLD_BUFFER_PERCENT. A repair that reaches the cap ends the stage with an
# error.
if {[info exists ::env(HOLD_BUFFER_PERCENT)] && $::env(HOLD_BUFFER_PERCENT) ne "" &&
    [info procs ::flow_repair_timing_helper] eq ""} {
  rename ::repair_timing_helper ::flow_repair_timing_helper
  proc ::repair_timing_helper {args} {
    ::hold_repair_report before
    ::flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
    ::hold_repair_report after
  }
}

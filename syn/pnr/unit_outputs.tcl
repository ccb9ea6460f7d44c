# ============================================================================
# unit_outputs.tcl : keep the logic behind unit outputs that nothing reads
# ============================================================================
# The floorplan step removes logic whose outputs nothing reads. Inside a unit
# that takes the logic behind outputs that the top leaves unread, and the
# routed unit then differs from its RTL at those ports. The driver of each
# such output is marked dont_touch before it, which keeps the logic behind
# it, so every unit keeps each port of its RTL. unit_outputs_free.tcl lifts
# the marks after the floorplan, so that the repairs may size these cells.
# The units are one level below the top and hold no modules of their own.

# Unit ports kept, by the router's hook of every stage
if {[info exists ::env(PNR_PORTS_HOOK)] && $::env(PNR_PORTS_HOOK) ne ""} {
  source $::env(PNR_PORTS_HOOK)
}

# Leaf pins of a direction on a net of the top, and on the nets inside the
# units whose ports of that direction the net reaches: for inputs the loads
# outside the driving unit, for outputs the drivers inside it
proc unit_net_pins {net direction} {
  set found {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne $direction} {
      continue
    }
    if {![get_property $pin is_hierarchical]} {
      lappend found $pin
      continue
    }
    set inside [get_nets -quiet [get_full_name $pin]]
    foreach inner [get_pins -quiet -of_objects $inside] {
      if {![get_property $inner is_hierarchical] && [get_property $inner direction] eq $direction} {
        lappend found $inner
      }
    }
  }
  return $found
}

# The flow sources this file inside a procedure, so the list is global
set ::unit_outputs_kept {}
foreach unit [get_cells -quiet *] {
  if {![get_property $unit is_hierarchical]} {
    continue
  }
  foreach port [get_pins -quiet [get_full_name $unit]/*] {
    if {[get_property $port direction] ne "output"} {
      continue
    }
    set net [get_nets -quiet -of_objects $port]
    if {[llength $net] == 0} {
      continue
    }
    if {[llength [get_ports -quiet -of_objects $net]] > 0 ||
        [llength [unit_net_pins $net input]] > 0} {
      continue
    }
    foreach driver [unit_net_pins $net output] {
      set cell [get_cells -of_objects $driver]
      set_dont_touch $cell
      lappend ::unit_outputs_kept $cell
    }
  }
}
puts "unit_outputs: drivers of [llength $::unit_outputs_kept] unit outputs that the top leaves unread kept"

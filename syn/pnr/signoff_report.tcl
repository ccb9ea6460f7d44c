# ============================================================================
# signoff_report.tcl : routed slack per corner, area, unrouted nets
# ============================================================================
# Runs after the flow's final report, on the extracted parasitics, and
# writes one "name corner value" or "name value" line per figure.

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report      [open $report_path w]

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $report [format "setup_worst %s %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $report [format "setup_total %s %.1f" $corner [sta::total_negative_slack -corner $corner -max]]
  puts $report [format "hold_worst  %s %.1f" $corner [sta::worst_slack -corner $corner -min]]
  puts $report [format "hold_total  %s %.1f" $corner [sta::total_negative_slack -corner $corner -min]]
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set block      [ord::get_db_block]
set dbu        [$block getDefUnits]
set std_cells  0
set macros     0
set cell_area  0.0
set macro_area 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr std_cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die       [$block getDieArea]

puts $report "std_cells $std_cells"
puts $report "macros $macros"
puts $report [format "cell_area %.1f" $cell_area]
puts $report [format "macro_area %.1f" $macro_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "die_size %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $report [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------
# A signal or clock net with two or more pins and no wire is unrouted
set routed   0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $report "unrouted_net [$net getName]"
    }
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

close $report
puts "signoff_report: $report_path"

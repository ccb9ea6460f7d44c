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
# Clock tree latency per corner
# ----------------------------------------------------------------------------
# Earliest and latest arrival of the rising clock at a register clock pin,
# read from the latency report, for the latency values of the constraints
foreach corner $::env(CORNERS) {
  sta::with_output_to_variable latency_text {
    report_clock_latency -corner $corner -digits 1
  }
  set fall_at    [string first "fall -> fall" $latency_text]
  set block_text [string range $latency_text 0 [expr {$fall_at < 0 ? "end" : $fall_at - 1}]]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $block_text -> earliest latest]} {
    error "signoff_report: no clock latency at $corner"
  }
  puts $report [format "clock_latency %s %.1f %.1f" $corner $earliest $latest]
}

# ----------------------------------------------------------------------------
# Port paths per corner
# ----------------------------------------------------------------------------
# Worst setup and hold slack of the paths from the inputs and to the outputs,
# which the constraints time from the reference clock pin of the SoC's flops
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    foreach side {inputs outputs} {
      if {$side eq "inputs"} {
        set ends [find_timing_paths -from [all_inputs -no_clocks] -corner $corner \
                    -path_delay $check -group_path_count 1]
      } else {
        set ends [find_timing_paths -to [all_outputs] -corner $corner \
                    -path_delay $check -group_path_count 1]
      }
      if {[llength $ends] == 0} {
        error "signoff_report: no $check path of the $side at $corner"
      }
      set worst ""
      foreach end $ends {
        set slack [get_property $end slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      set kind [expr {$check eq "max" ? "setup" : "hold"}]
      puts $report [format "port_%s_%s %s %.1f" $kind $side $corner $worst]
    }
  }
}

# ----------------------------------------------------------------------------
# Hold buffers
# ----------------------------------------------------------------------------
# The hold repair names its buffers hold<n>, and the port buffers of the
# flow are input<n> and output<n>. A chain of hold buffers is counted as
# behind an input port, before an output port, or between registers, with
# the port buffers taken as part of the port.
proc hold_buffer {inst} {
  regexp {(^|/)hold[0-9]+$} [$inst getName]
}

proc port_buffer {inst kind} {
  regexp "(^|/)${kind}\[0-9\]+\$" [$inst getName]
}

proc signal_terms {inst direction} {
  set terms {}
  foreach term [$inst getITerms] {
    if {[$term getSigType] ne "SIGNAL"} {
      continue
    }
    if {($direction eq "in" && [$term isInputSignal]) ||
        ($direction eq "out" && [$term isOutputSignal])} {
      lappend terms $term
    }
  }
  return $terms
}

proc chain_starts_at_port {inst} {
  for {set depth 0} {$depth < 1000} {incr depth} {
    set net [[lindex [signal_terms $inst in] 0] getNet]
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "INPUT"} {
        return 1
      }
    }
    set driver ""
    foreach term [$net getITerms] {
      if {[$term isOutputSignal]} {
        set driver [$term getInst]
      }
    }
    if {$driver eq "" || !([hold_buffer $driver] || [port_buffer $driver input])} {
      return 0
    }
    set inst $driver
  }
  return 0
}

proc chain_ends_at_port {inst} {
  set pending [list $inst]
  while {[llength $pending] > 0} {
    set inst    [lindex $pending 0]
    set pending [lrange $pending 1 end]
    set net [[lindex [signal_terms $inst out] 0] getNet]
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "OUTPUT"} {
        return 1
      }
    }
    foreach term [$net getITerms] {
      set load [$term getInst]
      if {[$term isInputSignal] && ([hold_buffer $load] || [port_buffer $load output])} {
        lappend pending $load
      }
    }
  }
  return 0
}

set hold_inputs  0
set hold_outputs 0
set hold_flops   0
foreach inst [$block getInsts] {
  if {![hold_buffer $inst]} {
    continue
  }
  if {[chain_starts_at_port $inst]} {
    incr hold_inputs
  } elseif {[chain_ends_at_port $inst]} {
    incr hold_outputs
  } else {
    incr hold_flops
  }
}
puts $report "hold_buffers [expr {$hold_inputs + $hold_outputs + $hold_flops}]"
puts $report "hold_buffers_inputs $hold_inputs"
puts $report "hold_buffers_outputs $hold_outputs"
puts $report "hold_buffers_registers $hold_flops"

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

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
set paths_path $::env(REPORTS_DIR)/6_signoff_paths.rpt
set paths      [open $paths_path w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts $paths "==== $corner $check"
    sta::with_output_to_variable path_text {
      report_checks -corner $corner -path_delay $check -group_path_count 5 \
        -fields {slew cap fanout} -format full_clock_expanded
    }
    puts $paths $path_text
  }
}
close $paths
puts "signoff_report: $paths_path"

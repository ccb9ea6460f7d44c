# ============================================================================
# unit_outputs_free.tcl : lift the marks of unit_outputs.tcl
# ============================================================================

if {![info exists ::unit_outputs_kept]} {
  error "unit_outputs: no list of kept drivers, unit_outputs.tcl did not run"
}
foreach cell $::unit_outputs_kept {
  unset_dont_touch $cell
}
puts "unit_outputs: [llength $::unit_outputs_kept] drivers free again"

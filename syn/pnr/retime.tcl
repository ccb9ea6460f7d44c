# ============================================================================
# retime.tcl : routed layout timed again under the current constraints
# ============================================================================

# As many threads as the layout takes
if {[info exists ::env(NUM_CORES)] && $::env(NUM_CORES) ne ""} {
  set_thread_count $::env(NUM_CORES)
}

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

read_db $::env(ODB_FILE)
read_sdc $::env(SDC_FILE)

# The routed figures time the clear and preset pins, as the flow does from
# the resize step on
source $::env(PNR_DIR)/reset_timing.tcl

set_propagated_clock [all_clocks]
read_spef $::env(SPEF_FILE)

source $::env(PNR_DIR)/signoff_report.tcl

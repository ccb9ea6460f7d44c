# ============================================================================
# pre_cts.tcl : reset timing and hold repair cap before the clock tree
# ============================================================================

set pre_cts_dir [file dirname [file normalize [info script]]]
source $pre_cts_dir/reset_timing.tcl
source $pre_cts_dir/hold_repair.tcl

# ============================================================================
# pnr_ports.tcl : router hook, units keep their ports
# ============================================================================
# Each step that changes the netlist keeps new cells and logic on one side of
# a unit's port, so that every routed unit can be proved equal to its RTL on
# its own. Without it the repairs gave units new ports and left RTL outputs
# undriven. It is set again in every stage, before the stage's first step.

set_opt_config -keep_module_ports 1

# ============================================================================
# pnr.mk : layout, equivalence and netlist simulation commands
# ============================================================================

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The stock flow runs with the router in place of openroad. TMPDIR is kept
# short because abc, which the flow's synthesis step loads, hangs on a long
# one.
PNR_ROUTER     ?= $(shell command -v laypnr)
PNR_FLOW        = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                  OPENROAD_EXE=$(PNR_ROUTER) PNR_PORTS_HOOK=$(abspath tools/pnr_ports.tcl)

# One Tcl script in the router, which then exits
PNR_TCL_CMD     = $(PNR_ROUTER) -exit

# Synthesis for the layout and the equivalence check, with a stages folder
# that also writes the reference: TOP OUT_DIR - - STAGES_DIR
PNR_SYNTH_CMD   = gatesyn tools/synth.tcl

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# tools/equiv.sh TOP JOB_DIR NETLIST: the job file and the checker's run
EQUIV_CMD       = sh tools/equiv.sh
# tools/equiv_units.sh JOB_DIR NETLIST THREADS BUDGET_S UNIT..: one job a unit
EQUIV_UNITS_CMD = sh tools/equiv_units.sh

# ----------------------------------------------------------------------------
# Netlist simulation
# ----------------------------------------------------------------------------
# Four-state from X, cell models without their specify blocks
GATE_SIM_CMD    = poppy sim -nospecify

PNR_TOOL_NAMES  = gatesyn laypnr eqcheck poppy

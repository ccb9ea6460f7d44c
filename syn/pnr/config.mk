# ============================================================================
# config.mk : layout settings of the top on ASAP7
# ============================================================================
# PNR_NETLIST is the synthesis netlist, PNR_DIR this folder and
# PNR_PORTS_HOOK the router's hook that keeps the units' ports, all set by
# the Makefile.

export PLATFORM         = asap7
export DESIGN_NAME      = pcpm_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)

export VERILOG_FILES       = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/pcpm_top.sdc

# The units stay modules of their own through synthesis and layout, so that
# each routed unit can be proved equal to its RTL
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x32.lib \
                         $(LIB_DIR)/fakeram7_2048x39.lib

# The macros have no layout of their own in the kit
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# The repairs before detailed routing see estimated wires. The extracted
# setup slack came out up to 35 ps worse, so setup repair aims 40 ps above
# zero. Extracted hold slack came out no worse than the estimate once the
# hold repair could finish, and hold repair aims 30 ps above the 50 ps of
# hold uncertainty.
export SETUP_SLACK_MARGIN = 40
export HOLD_SLACK_MARGIN  = 30

# Cap on the hold repair's buffers, in percent of the cells. The default of
# 20% stopped both repairs short; hold_repair.tcl passes this one.
export HOLD_BUFFER_PERCENT = 60

# ----------------------------------------------------------------------------
# Module ports and reset timing
# ----------------------------------------------------------------------------
# Every stage that changes the netlist keeps the units' ports. The floorplan
# also keeps the logic behind unit outputs that the top leaves unread. The
# stages from the resize step to clock tree synthesis reload the floorplan's
# constraints, so each of them also takes the reset exception off again.
export PNR_PORTS_HOOK
export PRE_SYNTH_TCL                    = $(PNR_PORTS_HOOK)
export PRE_FLOORPLAN_TCL                = $(PNR_DIR)/unit_outputs.tcl
export POST_FLOORPLAN_TCL               = $(PNR_DIR)/unit_outputs_free.tcl
export PRE_GLOBAL_PLACE_TCL             = $(PNR_PORTS_HOOK)
export PRE_RESIZE_TCL                   = $(PNR_DIR)/reset_timing.tcl
export PRE_DETAIL_PLACE_TCL             = $(PNR_DIR)/reset_timing.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)/reset_timing.tcl
export PRE_CTS_TCL                      = $(PNR_DIR)/pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(PNR_DIR)/hold_repair.tcl
export PRE_DETAIL_ROUTE_TCL             = $(PNR_PORTS_HOOK)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff_report.tcl

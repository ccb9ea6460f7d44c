# ============================================================================
# synth.tcl : slow-corner ASAP7 synthesis of the top or one unit
# ============================================================================
# gatesyn tools/synth.tcl [TOP [OUT_DIR [FILE_LIST [SDC [STAGES_DIR]]]]]
# Run from the repository root. A word given as "-" keeps its default.

proc argument {index default} {
  set word [lindex $::argv $index]
  expr {$word eq "" || $word eq "-" ? $default : $word}
}

set top        [argument 0 pcpm_top]
set is_unit    [expr {$top ne "pcpm_top"}]
set out_dir    [argument 1 build/synth/$top]
set file_list  [argument 2 [expr {$is_unit ? "" : "rtl/pcpm_syn.f"}]]
set sdc_file   [argument 3 [expr {$is_unit ? "syn/pcpm_unit.sdc" : "syn/pcpm_top.sdc"}]]
set stages_dir [argument 4 ""]

# High effort closes the misses of a few picoseconds that medium leaves
set effort     [expr {[info exists env(SYNTH_EFFORT)] ? $env(SYNTH_EFFORT) : "high"}]

file mkdir $out_dir

# ----------------------------------------------------------------------------
# Slow-corner libraries
# ----------------------------------------------------------------------------
set platform_dir "$env(FLOW_HOME)/platforms/asap7"
set lib_dir      "$platform_dir/lib/NLDM"
set lef_dir      "$platform_dir/lef"

# The first library sets the units, so the macros come last
set libraries [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
    $lib_dir/fakeram7_256x32.lib                          \
    $lib_dir/fakeram7_2048x39.lib]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libraries

# Technology wires for the layout estimate
read_lef [list \
    $lef_dir/asap7_tech_1x_201209.lef        \
    $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef \
    $lef_dir/fakeram7_256x32.lef             \
    $lef_dir/fakeram7_2048x39.lef]

set_thread_count 2

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
set includes {}
set sources  {}

# A unit without a file list takes its own files and the shared RAM and reset
if {$file_list eq ""} {
  lappend includes -include rtl/include
  set sources [lsort [glob -nocomplain rtl/$top.v rtl/${top}_*.v]]
  lappend sources rtl/pcpm_ram_sp.v rtl/pcpm_rst_sync.v
} else {
  set channel [open $file_list]
  set words   [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  foreach word $words {
    if {[regexp {^\+incdir\+(.+?)\+?$} $word -> folder]} {
      lappend includes -include $folder
    } else {
      lappend sources $word
    }
  }
}

# Units kept as modules, each built where it stands with the ports of the
# text, for the layout and the equivalence check unit by unit
if {[info exists env(SYNTH_KEEP_MODULES)] && $env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -in_place {*}$env(SYNTH_KEEP_MODULES)
}

# Registers kept one for one with those of the text, constant and equal ones
# included, so that the equivalence check pairs each register of a unit by
# its name (set for the layout's synthesis)
if {[info exists env(SYNTH_KEEP_REGISTERS)] && $env(SYNTH_KEEP_REGISTERS) eq "1"} {
  set_register_policy keep
  set_keep_registers
}

# The RAM macros have Liberty models and stay instances
read_rtl -top $top {*}$includes {*}$sources
set_design_rules -same_polarity -no_loops
read_sdc $sdc_file

# Margin build: the same constraints with the clock tightened, because at the
# real period synthesis trades any spare time for area
if {[info exists env(SYNTH_PERIOD)] && $env(SYNTH_PERIOD) ne ""} {
  create_clock -name clk -period $env(SYNTH_PERIOD) [get_ports clk]
  set_clock_uncertainty 50 [get_clocks clk]
}

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
if {$stages_dir ne ""} {
  synthesize -effort $effort -stages $stages_dir
} else {
  synthesize -effort $effort
}

write_netlist $out_dir/$top.v

# Reference for the equivalence checker, beside the netlist it guides
if {$stages_dir ne ""} {
  write_reference -findings $out_dir/reference.found $out_dir/reference.v
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results                            > $out_dir/results.txt
report_cell_usage                         > $out_dir/cells.txt
report_memories                           > $out_dir/memories.txt
report_estimate -path_count 4             > $out_dir/estimate.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 20              > $out_dir/paths.txt

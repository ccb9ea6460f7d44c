#!/bin/sh
# ============================================================================
# equiv_units.sh : equivalence of each unit of a hierarchical netlist
# ============================================================================
# sh tools/equiv_units.sh JOB_DIR NETLIST THREADS BUDGET_S UNIT..
# Each unit gets JOB_DIR/UNIT with its reference from the RTL, a copy of the
# netlist and a job file, and eqcheck runs there with the unit as the top of
# both designs. The RAM macros are boxes compared at their pins. A line per
# unit goes to JOB_DIR/summary.txt, and the run fails unless every unit
# ends with exit 0. The top is checked with the other units named as boxes,
# in the reference and in its copy of the netlist alike.

set -u

job_dir=$1
netlist=$2
threads=$3
budget=$4
shift 4

lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
libraries="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib_dir/fakeram7_256x32.lib \
$lib_dir/fakeram7_2048x39.lib"

if [ ! -f "$netlist" ]; then
  echo "equiv: missing netlist $netlist" >&2
  exit 5
fi

units="$*"
repo=$(pwd -P)
mkdir -p "$job_dir"
job_dir=$(cd "$job_dir" && pwd -P)
summary="$job_dir/summary.txt"
: > "$summary"
status=0

for unit in "$@"; do
  unit_dir="$job_dir/$unit"
  rm -rf "$unit_dir"
  mkdir -p "$unit_dir/out"
  # Reference of the unit from the RTL, the units below the top as boxes
  lib_args=""
  for library in $libraries; do
    lib_args="$lib_args --lib $library"
  done
  if [ "$unit" = pcpm_top ]; then
    boxes=""
    for other in $units; do
      if [ "$other" != pcpm_top ]; then
        lib_args="$lib_args --blackbox $other"
        boxes="$boxes $other"
      fi
    done
    awk -v boxes="$boxes" '
      BEGIN { split(boxes, names, " "); for (i in names) boxed[names[i]] = 1 }
      /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in boxed) }
      !skip { print }
      /^endmodule/ { skip = 0 }
    ' "$netlist" > "$unit_dir/out/netlist.v"
  else
    cp "$netlist" "$unit_dir/out/netlist.v"
  fi
  if ! gatesyn ref --top "$unit" $lib_args -o "$unit_dir/out/reference.v" \
       --findings "$unit_dir/out/reference.found" -f "$repo/rtl/pcpm_syn.f" \
       > "$unit_dir/reference.log" 2>&1; then
    echo "$unit reference_failed" | tee -a "$summary"
    status=1
    continue
  fi

  quoted=$(echo $libraries | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")
  cat > "$unit_dir/job.yaml" <<JOB
input_paths:
  - ['out/reference.v', 'out/reference.v.boxes']
  - ['out/netlist.v', 'out/reference.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$quoted]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'equiv.log'
JOB

  start=$(date +%s)
  (cd "$unit_dir" && eqcheck --config job.yaml > run.log 2>&1)
  code=$?
  seconds=$(( $(date +%s) - start ))
  verdict=$(grep -m1 "Verdict:" "$unit_dir/run.log" | sed 's/.*Verdict: //')
  echo "$unit exit $code ${seconds}s $verdict" | tee -a "$summary"
  if [ "$code" -ne 0 ]; then
    status=1
  fi
done

exit $status

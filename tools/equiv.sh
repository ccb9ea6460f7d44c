#!/bin/sh
# ============================================================================
# equiv.sh : equivalence check of one netlist against its reference
# ============================================================================
# sh tools/equiv.sh TOP JOB_DIR NETLIST [THREADS [BUDGET_S]]
# JOB_DIR/out holds the synthesis run with a stages folder: reference.v,
# reference.v.boxes, stages/ and the netlist, given by its name in out/.
# The checker refuses inputs in its working folder and paths through a
# symbolic link, so it runs in the real JOB_DIR with the inputs one below.

set -eu

top=$1
job_dir=$2
netlist=$3
threads=${4:-4}
budget=${5:-3600}

lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
job_dir=$(cd "$job_dir" && pwd -P)

for file in out/reference.v out/reference.v.boxes "out/$netlist" out/stages; do
  if [ ! -e "$job_dir/$file" ]; then
    echo "equiv: missing $job_dir/$file" >&2
    exit 5
  fi
done

cat > "$job_dir/job.yaml" <<JOB
input_paths:
  - ['out/reference.v', 'out/reference.v.boxes']
  - ['out/$netlist', 'out/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', '$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz', '$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz', '$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz', '$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib', '$lib_dir/fakeram7_256x32.lib', '$lib_dir/fakeram7_2048x39.lib']
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 3
hints: ['out/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'equiv.log'
JOB

cd "$job_dir"
eqcheck --config job.yaml

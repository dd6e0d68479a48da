#!/usr/bin/env bash
# tools/lec.sh TOP SYNTH_DIR ROUTED_NETLIST WORK_DIR
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder
set -euo pipefail
top=$1
synth_dir=$2
netlist=$3
work=$4

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"

libs=""
for lib in $LEC_LIBS; do
  libs+="'$lib', "
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $LEC_WALL_S
threads: 2
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
echo "eqcheck exit $status"
exit $status

#!/bin/bash
# usage: equiv.sh TOP WORK NETLIST STAGES FILE_LIST DEFINES PARAMETERS THREADS LIBRARY...
set -euo pipefail

top=$1
work=$2
netlist=$3
stages=$4
file_list=$5
defines=$6
parameters=$7
threads=$8
shift 8
libraries=("$@")

synth=${SYNTH:-gatesyn}
equiv=${EQUIV:-eqcheck}

rm -rf "$work"
mkdir -p "$work/in"

# reference
rtl_options=()
for define in $defines; do
  rtl_options+=(-D "$define")
done
for parameter in $parameters; do
  rtl_options+=("-G$parameter")
done
"$synth" ref --top "$top" $(printf -- '--lib %s ' "${libraries[@]}") "${rtl_options[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1

# The checker refuses inputs in its own folder and paths through links, so the inputs are
# copied one folder below a real path.
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"
work=$(realpath "$work")

library_list=$(printf "'%s', " "${libraries[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${library_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: report.json
log_file: check.log
JOB

status=0
(cd "$work" && "$equiv" --config job.yaml > run.log 2>&1) || status=$?
case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="not run (exit $status)" ;;
esac
echo "equivalence $verdict" > "$work/result.txt"
tail -n 3 "$work/run.log"
exit $status

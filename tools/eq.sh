#!/usr/bin/env bash
# Equivalence check of a routed unit netlist against its RTL
# Usage: eq.sh EQ_DIR TOP NETLIST STAGES_DIR FILELIST MACRO_FILELIST LIBS [-G NAME=VALUE ...]
set -uo pipefail

eq_dir=$1
top=$2
netlist=$3
stages=$4
filelist=$5
macro_list=$6
libs=$7
shift 7
budget=${EQ_BUDGET_S:-3600}
threads=${EQ_THREADS:-${PNR_CORES:-3}}

# eqcheck refuses links and inputs in its working folder, so it runs in the
# real folder with copies of its inputs one level below.
rm -rf "$eq_dir"
mkdir -p "$eq_dir/in"
eq_dir=$(realpath "$eq_dir")
cd "$eq_dir"

verdict() {
  echo "$1" > verdict
  echo "equivalence of $top: $1"
  [[ $1 == pass ]]
}

# The macro models only give the modules, which stay black boxes on both sides
# and are compared at their pins.
boxes=()
macro_dir=$(dirname "$macro_list")
while read -r model; do
  [[ -z $model || $model == "//"* ]] && continue
  boxes+=(--blackbox "$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$macro_dir/$model")")
done < "$macro_list"

status=0
gatesyn ref --top "$top" "${boxes[@]}" "$@" --findings in/findings.txt -o in/ref.v \
  -F "$filelist" -F "$macro_list" > ref.log 2>&1 || status=$?
[[ $status -eq 0 && -s in/ref.v ]] || { verdict "fail (reference not written, exit $status, log $eq_dir/ref.log)"; exit 1; }

# Under golden_x free, an x of the RTL has to be matched by any value, so
# findings of x, undriven nets or case pragmas would make the check stricter
# than the RTL means. They are shown here so that a fail can be read.
grep -E '^(x|undriven|full_case|parallel_case|latch|stop)\b' in/findings.txt || true

cp "$netlist" in/net.v
cp -r "$stages" in/stages

# The stages instantiate the macros without defining them, and eqcheck drops
# a ladder that it cannot read ("ladder left out") and then searches without
# it, so every stage gets the black boxes of the reference appended.
for stage in in/stages/*.v; do
  cat in/ref.v.boxes >> "$stage"
done

# A top with EQ_CONTROLS_<top>=plain is proved without the control rule,
# which pairs every register that drives a clear with one of the reference.
# The checker requires instead that the netlist's clocks pass buffers only
# and that its clears come from one input or synchronizer.
controls_var=EQ_CONTROLS_$top
controls=${!controls_var:-}
control_keys=""
case $controls in
  "") ;;
  plain) control_keys="control_rule: off
controls: plain" ;;
  *) verdict "fail ($controls_var '$controls' is not plain)"; exit 1 ;;
esac

lib_list=$(for lib in $libs; do printf "'%s', " "$(realpath "$lib")"; done)
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eq.log
JOB
[[ -z $control_keys ]] || echo "$control_keys" >> job.yaml

status=0
nice eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log

# Exit 0 is the only pass: 1 is a difference, 2 no answer within the budget,
# and the rest a refused input or a tool that could not run.
case $status in
  0) verdict pass ;;
  1) verdict "fail (not equivalent, exit 1)" ;;
  2) verdict "fail (no answer, exit 2)" ;;
  *) verdict "fail (exit $status, log $eq_dir/run.log)" ;;
esac

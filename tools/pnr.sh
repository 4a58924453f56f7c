#!/usr/bin/env bash
# Synthesis, layout and equivalence check of one unit
# Usage: pnr.sh OUT_DIR UNIT FILELIST MACRO_FILELIST SDC CONFIG [-G NAME=VALUE ...]
set -uo pipefail

out_dir=$1
unit=$2
filelist=$(realpath "$3")
macro_list=$(realpath "$4")
sdc=$(realpath "$5")
config=$(realpath "$6")
shift 6

tools_dir=$(cd "$(dirname "$0")" && pwd)
platform=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}/platforms/asap7
lib_dir=$platform/lib/NLDM
cell_limit=${PNR_CELL_LIMIT:-40000}
cores=${PNR_CORES:-3}
router=$(command -v "${ROUTER_EXE:-laypnr}") || { echo "layout of $unit: router ${ROUTER_EXE:-laypnr} not found" >&2; exit 1; }

params=()
while [[ $# -gt 0 ]]; do
  case $1 in
    -G) params+=("$2"); shift 2 ;;
    -G*) params+=("${1#-G}"); shift ;;
    *) echo "layout of $unit: unknown option $1" >&2; exit 1 ;;
  esac
done

# slow-corner standard cells, then the macros of the model list
cells=()
for group in SIMPLE_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  cells+=("$lib_dir/asap7sc7p5t_$group")
done
macros=()
macro_dir=$(dirname "$macro_list")
while read -r model; do
  [[ -z $model || $model == "//"* ]] && continue
  for module in $(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$macro_dir/$model"); do
    macros+=("$lib_dir/$module.lib")
  done
done < "$macro_list"
for lib in "${cells[@]}" "${macros[@]}"; do
  [[ -f $lib ]] || { echo "layout of $unit: missing library $lib" >&2; exit 1; }
done

mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
synth_dir=$out_dir/synth
work_dir=$out_dir/flow
rm -rf "$synth_dir" "$work_dir" "$out_dir/eq" "$out_dir/src" "$out_dir"/*.log "$out_dir/verdict"
mkdir -p "$synth_dir"

# Synthesis and the reference of the equivalence check read one copy of the
# sources, so that an edit during the run cannot come between them.
source_dir=$(dirname "$filelist")
macro_path=$(realpath --relative-to="$source_dir" "$macro_list")
[[ $macro_path != ../* ]] || { echo "layout of $unit: $macro_list lies outside $source_dir" >&2; exit 1; }
cp -r "$source_dir" "$out_dir/src"
filelist=$out_dir/src/$(basename "$filelist")
macro_list=$out_dir/src/$macro_path

# synthesis
log=$synth_dir/synth.log
record=$synth_dir/synth.run.json
status=0
nice gatesyn --run-record "$record" "$tools_dir/pnr_synth.tcl" "$synth_dir" "$unit" \
  "$filelist" "$sdc" "${SYNTH_THREADS:-$cores}" "${cells[*]} ${macros[*]}" "${params[*]}" \
  > "$log" 2>&1 || status=$?
grep -E '^(ERROR|Warning)|FLOW-04[02]' "$log" || true

fail() {
  echo "layout of $unit: $1"
  echo "fail $1" > "$out_dir/verdict"
  exit 1
}

if [[ $status -ne 0 || ! -s $synth_dir/$unit.v ]] || ! grep -q '"end": "pass"' "$record"; then
  fail "synthesis failed (exit $status, log $log)"
fi
grep -q 'FLOW-042' "$log" && fail "synthesis relaxed the clock (FLOW-042)"
if grep -qE '\[SDC-[0-9]+\]' "$log"; then
  grep -E '\[SDC-[0-9]+\]' "$log"
  fail "the constraints do not time every path"
fi
count=$(sed -n 's/.*\[FLOW-040\] \([0-9]\+\) cells.*/\1/p' "$log")
[[ -n $count ]] || fail "no cell count (FLOW-040) in $log"
echo "synthesis of $unit: $count cells"
echo "$count" > "$synth_dir/cell_count"
((count <= cell_limit)) || fail "$count cells, past the limit of $cell_limit for one layout"

# layout by the stock flow, started from our netlist
results=$work_dir/results/asap7/$unit/base
mkdir -p "$results"
cp "$synth_dir/$unit.v" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"
# The flow's own order of steps breaks under the -j and -k of a calling make.
status=0
nice env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
  make -f "$FLOW_HOME/Makefile" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  DESIGN_CONFIG="$config" WORK_HOME="$work_dir" DESIGN_NAME="$unit" \
  SYNTH_NETLIST_FILES="$synth_dir/$unit.v" OPENROAD_EXE="$router" \
  NUM_CORES="$cores" finish > "$out_dir/flow.log" 2>&1 || status=$?
[[ $status -eq 0 && -s $results/6_final.v ]] || fail "the flow failed (exit $status, log $out_dir/flow.log)"
echo "layout of $unit: routed"

echo routed > "$out_dir/verdict"

# equivalence of the routed netlist with the RTL, with its own verdict
"$tools_dir/eq.sh" "$out_dir/eq" "$unit" "$results/6_final.v" "$synth_dir/stages" \
  "$filelist" "$macro_list" "${cells[*]}" "${params[@]/#/-G}"

#!/usr/bin/env bash
# Gate-level simulation of a synthesized netlist with Poppy
# Usage: gate_sim.sh [--define NAME]... [--seed N] OUT_DIR NETLIST CELL_DIR TOP [FILE | -F LIST | -sv_lib LIB | +ARG]...
set -euo pipefail

defines=()
seed=1
while [[ $# -gt 0 ]]; do
  case $1 in
    --define) defines+=("+define+$2"); shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    *) break ;;
  esac
done
if [[ $# -lt 4 ]]; then
  echo "gate-level simulation: usage: $0 [--define NAME]... [--seed N] OUT_DIR NETLIST CELL_DIR TOP [FILE...]" >&2
  exit 2
fi

out_dir=$1
netlist=$2
cell_dir=$3
top=$4
shift 4

# netlist and cell models
if [[ ! -s $netlist ]]; then
  echo "gate-level simulation: netlist $netlist is missing or empty (run make synth first)" >&2
  exit 1
fi
shopt -s nullglob
cells=("$cell_dir"/*RVT*.v)
shopt -u nullglob
if [[ ${#cells[@]} -eq 0 || ! -f $cell_dir/empty.v ]]; then
  echo "gate-level simulation: no RVT cell models or empty.v in '$cell_dir'" >&2
  exit 1
fi
cell_args=()
for cell in "${cells[@]}" "$cell_dir/empty.v"; do
  cell_args+=(-v "$cell")
done

mkdir -p "$out_dir"
log=$out_dir/sim.log
rm -f "$log"

# Four-state run from X: no register initialization, and the cells' specify
# blocks are left out because the netlist carries no delays.
status=0
poppy sim -nospecify --top "$top" --seed "$seed" "${defines[@]}" \
  "${cell_args[@]}" "$netlist" "$@" > "$log" 2>&1 || status=$?

cat "$log"
echo "gate-level simulation of $top on $netlist: exit $status (log $log)"
exit "$status"

#!/usr/bin/env bash
# Equivalence proof of one mutant's module against the original
# Usage: prove.sh ID WORK_DIR
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
id=$1
work=$2

row=$(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
[[ -n $row ]] || { echo "prove.sh: no row $id"; exit 1; }
file=$(cut -f3 <<< "$row")
line=$(cut -f4 <<< "$row")
new=$(cut -f7 <<< "$row")
top=$(basename "$file" .sv)

rm -rf "$work"
mkdir -p "$work"
cp "$root/$file" "$work/gold.sv"
awk -v line="$line" -v text="$new" 'NR == line { print text; next } { print }' \
  "$root/$file" > "$work/gate.sv"

# every package of the mutant's block, in file-list order
filelist=$root/rtl/akb_ec.f
[[ $file == rtl/rc/* ]] && filelist=$root/rtl/akb_rc.f
packages=$(grep '_pkg\.sv$' "$filelist" | sed "s#^#$root/rtl/#" | tr '\n' ' ')

# A mutant of a register needs the sequential proof: ID_miter.sv compares
# the original with the mutant (renamed MODULE_gate) from reset, and PDR
# proves the outputs equal in every reachable state.
miter=$here/${id}_miter.sv
if [[ -f $miter ]]; then
  sed "s/^module $top\$/module ${top}_gate/" "$work/gate.sv" > "$work/gate_renamed.sv"
  grep -q "^module ${top}_gate\$" "$work/gate_renamed.sv" || { echo "$id: cannot rename $top in the mutant"; exit 1; }
  harness=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$miter" | head -n 1)
  cat > "$work/$id.sby" << SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D AKB_NO_SVA -I $root/rtl/include $packages $work/gold.sv $work/gate_renamed.sv $miter --top $harness
prep -top $harness
SBY
  cd "$work"
  sby -f -d "$work/sby" "$id.sby" > sby.log 2>&1 || true
  if grep -q 'DONE (PASS, rc=0)' sby.log; then
    echo "$id: equivalent"
  else
    tail -n 5 sby.log
    echo "$id: not proved"
    exit 1
  fi
  exit 0
fi

# The other modules of the block go in unchanged, so that a module with
# instances elaborates. PROVE_PARAMS_ID in prove_params.txt can shrink its
# tables for the proof.
others=$(grep -v -e '^[+-]' -e '_pkg\.sv$' "$filelist" | grep -v -E "(^|/)$top\.sv\$" | sed "s#^#$root/rtl/#" | tr '\n' ' ')
others="$others $(sed "s#^#$root/rtl/prim/#" "$root/rtl/prim/models.f" | tr '\n' ' ')"
params=$(awk -v id="$id" '$1 == id { $1 = ""; print }' "$here/prove_params.txt" 2> /dev/null)

design() {
  cat << DESIGN
read_slang -D AKB_NO_SVA -I $root/rtl/include $packages $others $work/$1.sv --top $top $params
prep -top $top
memory_map
opt -fast
async2sync
DESIGN
}

{
  echo "[gold]"
  design gold
  echo
  echo "[gate]"
  design gate
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 1"
} > "$work/$id.eqy"

cd "$work"
eqy -j "${JOBS:-4}" -f "$id.eqy" > eqy.log 2>&1 || true
if grep -q 'DONE (PASS, rc=0)' eqy.log; then
  echo "$id: equivalent"
else
  tail -n 5 eqy.log
  echo "$id: not proved"
  exit 1
fi

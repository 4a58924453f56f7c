#!/usr/bin/env bash
# Elaboration check under gatesyn's chip rules
# Usage: elab.sh OUT_DIR TOP FILELIST [MACRO_FILELIST] [NAME=VALUE ...]
set -euo pipefail

out_dir=$1
top=$2
filelist=$3
shift 3

# The macro models are trusted sources and stay black boxes, because the
# layout places the macros themselves.
macro_args=()
if [[ $# -gt 0 && $1 != *=* ]]; then
  macro_list=$1
  shift
  macro_dir=$(dirname "$macro_list")
  while read -r model; do
    [[ -z $model || $model == "//"* ]] && continue
    macro_args+=(--ours "$macro_dir/$model")
    for module in $(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$macro_dir/$model"); do
      macro_args+=(--blackbox "$module")
    done
  done < "$macro_list"
fi

# build parameters
param_args=()
for param in "$@"; do
  param_args+=(-G "$param")
done

mkdir -p "$out_dir"
log=$out_dir/elab.log
record=$out_dir/elab.run.json
rm -f "$log" "$record"

status=0
gatesyn --run-record "$record" lint --top "$top" --rules chip --no-latches \
  "${macro_args[@]}" "${param_args[@]}" -F "$filelist" > "$log" 2>&1 || status=$?

# findings
grep -E '^(ERROR|Warning|Error)|LINT-' "$log" || true

# Only a run that exits 0 with a record of pass and no error or rule finding
# in its log passes, so a crash, a cut run or a missing record fails. Other
# warnings are shown above but do not fail the check.
verdict=fail
if [[ $status -eq 0 && -s $record ]] &&
  grep -q '"end": "pass"' "$record" &&
  grep -q '"exit_code": 0' "$record" &&
  grep -q '"name": "lint_rules", "state": "pass"' "$record" &&
  ! grep -qE '^(ERROR|Error)|LINT-' "$log"; then
  verdict=pass
fi

echo "elaboration check of $top: $verdict (exit $status, log $log)"
[[ $verdict == pass ]]

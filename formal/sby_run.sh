#!/bin/sh
# Runs tasks of a SymbiYosys file: sby_run.sh SBY_FILE WORK_DIR TASK...
# Every task must end in PASS; a failed, undecided or missing run fails.
set -u
if [ $# -lt 3 ]; then
  echo "usage: sby_run.sh SBY_FILE WORK_DIR TASK..." >&2
  exit 2
fi
file=$1
work=$2
shift 2
sby=${SBY:-sby}
name=$(basename "$file" .sby)

command -v "$sby" > /dev/null || { echo "$name: $sby not found" >&2; exit 1; }
[ -f "$file" ] || { echo "$name: $file not found" >&2; exit 1; }
mkdir -p "$work" || exit 1
work=$(cd "$work" && pwd)
cd "$(dirname "$file")" || exit 1

status=0
for task in "$@"; do
  rm -rf "$work/${name}_$task"
  start=$(date +%s)
  TMPDIR=${TMPDIR:-/tmp} "$sby" -f --prefix "$work/$name" "$(basename "$file")" "$task" \
    > "$work/$task.log" 2>&1
  result=$(cut -d' ' -f1 "$work/${name}_$task/status" 2>/dev/null)
  echo "$name $task: ${result:-no result} ($(($(date +%s) - start)) s)"
  if [ "$result" != PASS ]; then
    tail -n 8 "$work/$task.log"
    status=1
  fi
done
exit $status

#!/usr/bin/env bash
# Mutant runner
# Usage: run.sh --build DIR [--jobs N] [--all] [ID ...]
#        run.sh --tests [--all]
# SIM_ELAB_CMD and SIM_TOP_OPT come from tools/tools.mk through make mutants.
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
ci_units=$here/ci_units.txt
waivers=$here/waivers.txt

: "${MUTANT_TIMEOUT:=600}"
: "${MUTANT_MAX_CYCLES:=}"

# rows as tab-separated fields, comments and the header left out
rows() {
  awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8' "$table"
}

# Rows of the units in ci_units.txt, unless --all or IDs are given
selected_rows() {
  if [[ $all -eq 1 ]]; then
    rows
  elif [[ ${#ids[@]} -gt 0 ]]; then
    rows | awk -F'\t' -v list=" ${ids[*]} " 'index(list, " " $1 " ")'
  else
    [[ -f $ci_units ]] || return 0
    rows | awk -F'\t' 'NR == FNR { if (!/^#/ && NF) unit[$1] = 1; next } $2 in unit' "$ci_units" -
  fi
}

# Sources as the checkout has them: tracked files that still exist, and new
# files inside the folders that hold tracked ones. Build folders and the
# temporary files that runs leave at the top are not sources, and copying
# them would take every other build folder along.
sources() {
  local folders
  if ! folders=$(cd "$root" && git ls-files -c 2> /dev/null | awk -F/ 'NF > 1 { print $1 }' | sort -u); then
    (cd "$root" && find . -path ./.git -prune -o -path './build*' -prune -o -type f -print0)
    return
  fi
  (cd "$root" && {
    git ls-files -z -c
    # shellcheck disable=SC2086
    git ls-files -z -o --exclude-standard -- $folders
  } | while IFS= read -r -d '' path; do
    if [[ -f $path ]]; then printf '%s\0' "$path"; fi
  done)
}

waiver_of() {
  [[ -f $waivers ]] || return 0
  awk -v id="$1" '$1 == id { $1 = ""; sub(/^ /, ""); print; exit }' "$waivers"
}

# one mutant: copy, apply, build, run its test
run_one() {
  local id=$1 row unit file line kind old new test
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  IFS=$'\t' read -r _ unit file line kind old new test <<< "$row"

  local work=$build/mutants/$id
  local status
  rm -rf "$work"
  mkdir -p "$work/src" "$build/results/mutants" "$build/logs/mutants"
  exec > "$build/logs/mutants/$id.log" 2>&1
  echo "$id $unit $file:$line ($kind) test $test"
  echo "- $old"
  echo "+ $new"

  sources | tar -C "$root" --null --ignore-failed-read -T - -cf - | tar -C "$work/src" -xf -

  # The test must pass on the unchanged sources first. A build error, a
  # changed line or a wall-clock time-out is no kill, while a failure that the
  # testbench's cycle watchdog reports is.
  if [[ $(cat "$build/results/$test" 2> /dev/null) != pass ]]; then
    status=baseline-fail
  elif [[ $(sed -n "${line}p" "$work/src/$file") != "$old" ]]; then
    status=line-gone
  else
    NEW=$new awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' \
      "$work/src/$file" > "$work/mutated"
    mv "$work/mutated" "$work/src/$file"
    local top=akb_ec
    [[ $file == rtl/rc/* ]] && top=akb_rc
    if ! (cd "$work/src" && $SIM_ELAB_CMD -F "rtl/$top.f" -F rtl/prim/models.f $SIM_TOP_OPT "$top"); then
      status=build-error
    else
      local rc=0
      timeout -k 30 "$MUTANT_TIMEOUT" make -C "$work/src" --no-print-directory \
        BUILD="$work/build" MAX_CYCLES="$MUTANT_MAX_CYCLES" "$work/build/results/$test" || rc=$?
      case "$rc:$(cat "$work/build/results/$test" 2> /dev/null)" in
        124:* | 137:*) status=timeout ;;
        0:fail) status=killed ;;
        0:pass) status=survived ;;
        *) status=error ;;
      esac
      cat "$work/build/logs/$test.log" 2> /dev/null || true
    fi
  fi

  local verdict=fail waiver
  waiver=$(waiver_of "$id")
  if [[ $status == killed ]]; then
    verdict=pass
  elif [[ $status == survived && $waiver == equivalent:* ]]; then
    # an equivalence claim stands only where its proof passes in this run
    if JOBS=4 "$here/prove.sh" "$id" "$work/proof" > "$work/proof.log" 2>&1; then
      status="survived, $waiver"
      verdict=pass
    else
      status="survived, equivalence not proved (log $work/proof.log)"
    fi
  elif [[ $status == survived && -n $waiver ]]; then
    status="survived, $waiver"
    verdict=pass
  fi
  echo "$status" > "$work/status"
  echo "$verdict" > "$build/results/mutants/$id"
  echo "result: $status"
}

all=0
jobs=1
build=
tests_only=0
one=
ids=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --all) all=1 ;;
    --jobs) jobs=$2; shift ;;
    --build) build=$2; shift ;;
    --tests) tests_only=1 ;;
    --one) one=$2; shift ;;
    -*) echo "run.sh: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1") ;;
  esac
  shift
done

if [[ $tests_only -eq 1 ]]; then
  [[ -f $table ]] && selected_rows | cut -f8 | sort -u
  exit 0
fi

[[ -n $build ]] || { echo "run.sh: --build DIR is required" >&2; exit 2; }
[[ -n ${SIM_ELAB_CMD:-} ]] || { echo "run.sh: SIM_ELAB_CMD is not set" >&2; exit 2; }
[[ -n ${SIM_TOP_OPT:-} ]] || { echo "run.sh: SIM_TOP_OPT is not set" >&2; exit 2; }
mkdir -p "$build/results/mutants" "$build/logs/mutants"

if [[ -n $one ]]; then
  run_one "$one"
  exit 0
fi

# a table that is missing or waives more than two survivors fails the run
rm -f "$build/results/mutants/table" "$build/results/mutants/waivers"
if [[ ! -f $table ]]; then
  echo "no mutant table: run dv/mutants/draw.sh" | tee "$build/logs/mutants/table.log"
  echo fail > "$build/results/mutants/table"
  echo "0 passed, 1 failed"
  exit 1
fi
# at most two waivers for each block's thirty rows
waived=$( [[ -f $waivers ]] && awk -F'\t' 'NR == FNR { if (!/^#/ && $1 != "id") block[$1] = ($3 ~ /^rtl\/rc\//) ? "Akebia-RC" : "Akebia-EC"; next }
  !/^#/ && $2 == "waived:" { split($0, word, " "); count[block[word[1]]]++ }
  END { for (b in count) if (count[b] > 2) print count[b] " waived mutants of " b }' "$table" "$waivers")
if [[ -n $waived ]]; then
  echo "$waived, at most 2 are allowed" | tee "$build/logs/mutants/waivers.log"
  echo fail > "$build/results/mutants/waivers"
fi

mapfile -t run_ids < <(selected_rows | cut -f1)
for id in "${run_ids[@]}"; do
  rm -f "$build/results/mutants/$id" "$build/mutants/$id/status"
done
export build MUTANT_TIMEOUT MUTANT_MAX_CYCLES SIM_ELAB_CMD SIM_TOP_OPT
if [[ ${#run_ids[@]} -gt 0 ]]; then
  printf '%s\n' "${run_ids[@]}" | nice xargs -P "$jobs" -I{} "$0" --build "$build" --one {}
fi

passed=0
failed=0
for id in "${run_ids[@]}" waivers; do
  if [[ $id == waivers ]]; then
    [[ -f $build/results/mutants/waivers ]] && failed=$((failed + 1))
    continue
  fi
  if [[ $(cat "$build/results/mutants/$id" 2> /dev/null) == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-6s %-22s %s\n' "$id" "$(rows | awk -F'\t' -v id="$id" '$1 == id { print $8 }')" \
    "$(cat "$build/mutants/$id/status" 2> /dev/null || echo "no result, see $build/logs/mutants/$id.log")"
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

#!/bin/sh
# Runs the akb_cabac_bae unit testbench: run.sh [sim|verilator] [BUILD_DIR] [SEEDS]
# SIM_CMD names the simulator; BUILD_DIR, SEEDS and MAX_CYCLES may come from
# the environment as well.
set -u
mode=${1:-sim}
build=${2:-${BUILD_DIR:-build/unit/bae}}
seeds=${3:-${SEEDS:-1 2 3}}
limit=""
if [ -n "${MAX_CYCLES:-}" ]; then
  limit="+max_cycles=$MAX_CYCLES"
fi
here=$(cd "$(dirname "$0")" && pwd)

mkdir -p "$build" || exit 1
cd "$build" || exit 1

case "$mode" in
  sim)
    if [ -z "${SIM_CMD:-}" ] || [ -z "${SIM_TOP_OPT:-}" ]; then
      echo "run.sh: SIM_CMD or SIM_TOP_OPT is not set" >&2
      exit 2
    fi
    ;;
  verilator)
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -F "$here/bae.f" \
      --top-module tb_cabac_bae -Mdir obj > build.log 2>&1 || { cat build.log; exit 1; }
    ;;
  *)
    echo "run.sh: unknown mode $mode" >&2
    exit 2
    ;;
esac

for seed in $seeds; do
  log=seed$seed.log
  if [ "$mode" = sim ]; then
    $SIM_CMD -F "$here/bae.f" "$SIM_TOP_OPT" tb_cabac_bae "+seed=$seed" $limit > "$log" 2>&1
  else
    ./obj/Vtb_cabac_bae "+seed=$seed" $limit > "$log" 2>&1
  fi
  status=$?
  cat "$log"
  # a crash or a missing result line fails as well as a reported error
  if [ "$status" -ne 0 ] || ! grep -q "tb_cabac_bae: PASS" "$log" || grep -q "FAIL" "$log"; then
    echo "akb_cabac_bae unit test, seed $seed: FAIL" >&2
    exit 1
  fi
done
echo "akb_cabac_bae unit test: PASS"

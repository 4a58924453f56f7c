#!/bin/sh
# Runs the akb_ep unit testbench: run.sh [sim|verilator] [BUILD_DIR] [SEED]
# SIM_CMD names the simulator; BUILD_DIR and MAX_CYCLES may come from the
# environment as well.
set -u
mode=${1:-sim}
build=${2:-${BUILD_DIR:-build/ep}}
seed=${3:-1}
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
    $SIM_CMD -F "$here/ep.f" "$SIM_TOP_OPT" tb_akb_ep "+seed=$seed" $limit > sim.log 2>&1
    status=$?
    ;;
  verilator)
    verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -F "$here/ep.f" \
      --top-module tb_akb_ep -Mdir obj > build.log 2>&1 || { cat build.log; exit 1; }
    ./obj/Vtb_akb_ep "+seed=$seed" $limit > sim.log 2>&1
    status=$?
    ;;
  *)
    echo "run.sh: unknown mode $mode" >&2
    exit 2
    ;;
esac

cat sim.log
# a crash or a missing result line fails as well as a reported error
if [ "$status" -ne 0 ] || ! grep -q "EP TEST PASSED" sim.log || grep -q "FAIL" sim.log; then
  echo "akb_ep unit test: FAIL" >&2
  exit 1
fi
echo "akb_ep unit test: PASS"

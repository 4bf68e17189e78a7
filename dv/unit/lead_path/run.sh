#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR [SEED...]
set -u

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR [SEED...]}
shift
seeds=("$@")
if [ ${#seeds[@]} -eq 0 ]; then
  seeds=(1 2 3 4 5)
fi
# The simulator runner takes WORK_DIR FILE_LIST TOP SEED [PLUSARG...] and fails on any error.
sim_run=${SIM_RUN:-$root/tools/sim.sh}
files=dv/unit/lead_path/files.f
top=tb_lead_path

mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root" || exit 1
passed=0
failed=0

judge() {
  local name=$1 log=$2 status=$3
  if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    passed=$((passed + 1))
    echo "ok     $name"
  else
    failed=$((failed + 1))
    echo "FAILED $name, see $log"
  fi
}

# PROJECT SIMULATOR
if [ -f "$sim_run" ]; then
  mkdir -p "$build/sim"
  for seed in "${seeds[@]}"; do
    log=$build/sim/seed_$seed.log
    bash "$sim_run" "$build/sim/work" "$files" "$top" "$seed" > "$log" 2>&1
    judge "simulator seed $seed" "$log" $?
  done
else
  failed=$((failed + 1))
  echo "FAILED simulator, no runner at $sim_run"
fi

# VERILATOR
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -f "$files" \
  --top-module "$top" -Mdir "$build/verilator" > "$build/verilator_build.log" 2>&1; then
  for seed in "${seeds[@]}"; do
    log=$build/verilator/seed_$seed.log
    "$build/verilator/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 > "$log" 2>&1
    judge "verilator seed $seed" "$log" $?
  done
else
  failed=$((failed + 1))
  echo "FAILED verilator build, see $build/verilator_build.log"
fi

echo "lead_path: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

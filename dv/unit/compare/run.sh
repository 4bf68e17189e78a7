#!/usr/bin/env bash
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
files=dv/unit/compare/files.f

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
  for seed in "${seeds[@]}"; do
    log=$build/sim/seed_$seed.log
    mkdir -p "$build/sim"
    bash "$sim_run" "$build/sim/work_$seed" "$files" tb_compare "$seed" "+seed=$seed" > "$log" 2>&1
    judge "simulator seed $seed" "$log" $?
  done
  log=$build/sim/long_hold.log
  bash "$sim_run" "$build/sim/work_long" "$files" tb_compare 7 +seed=7 +cycles=50000 +long_hold \
    > "$log" 2>&1
  judge "simulator long hold" "$log" $?
else
  failed=$((failed + 1))
  echo "FAILED simulator, no runner at $sim_run"
fi

# VERILATOR
if verilator --binary --timing --assert -j 4 -f "$files" --top-module tb_compare \
  -Mdir "$build/verilator" > "$build/verilator_build.log" 2>&1; then
  for seed in "${seeds[@]}"; do
    log=$build/verilator/seed_$seed.log
    "$build/verilator/Vtb_compare" "+seed=$seed" > "$log" 2>&1
    judge "verilator seed $seed" "$log" $?
  done
  log=$build/verilator/long_hold.log
  "$build/verilator/Vtb_compare" +seed=7 +cycles=50000 +long_hold > "$log" 2>&1
  judge "verilator long hold" "$log" $?
else
  failed=$((failed + 1))
  echo "FAILED verilator build, see $build/verilator_build.log"
fi

echo "compare: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

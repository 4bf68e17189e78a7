#!/usr/bin/env bash
# Usage: run_selftest.sh BUILD_DIR
set -u

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?usage: run_selftest.sh BUILD_DIR}
# The simulator runner takes WORK_DIR FILE_LIST TOP SEED [PLUSARG...] and fails on any error.
sim_run=${SIM_RUN:-$root/tools/sim.sh}
files=dv/core/selftest.f
top=hlsc_tb_core_selftest

# Program and seed of each run
runs=(
  "random 1" "random 2" "random 3" "random 4" "faults 5" "random_reset 6"
  "throughput 1" "throughput_random 1" "throughput_bursty 1"
  "isa_check 1" "store_burst 1" "nmi_handler 1" "wfi_sequence 1" "status_poll 1" "error_poll 1"
)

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
  for run in "${runs[@]}"; do
    read -r program seed <<< "$run"
    log=$build/sim/${program}_$seed.log
    bash "$sim_run" "$build/sim/work" "$files" "$top" "$seed" "+seed=$seed" "+program=$program" \
      > "$log" 2>&1
    judge "simulator $program seed $seed" "$log" $?
  done
else
  failed=$((failed + 1))
  echo "FAILED simulator, no runner at $sim_run"
fi

# VERILATOR
if verilator --binary --timing --assert --x-assign unique --x-initial unique -j 4 \
  -f "$files" --top-module "$top" -Mdir "$build/verilator" > "$build/verilator_build.log" 2>&1; then
  for run in "${runs[@]}"; do
    read -r program seed <<< "$run"
    log=$build/verilator/${program}_$seed.log
    "$build/verilator/V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" \
      "+program=$program" > "$log" 2>&1
    judge "verilator $program seed $seed" "$log" $?
  done
else
  failed=$((failed + 1))
  echo "FAILED verilator build, see $build/verilator_build.log"
fi

echo "core selftest: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

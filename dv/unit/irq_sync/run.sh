#!/usr/bin/env bash
# Interrupt synchronizer unit test on the project simulator and on Verilator.
# Usage: run.sh BUILD_DIR
set -u

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR}
sim_run=${SIM_RUN:-$root/tools/sim.sh}
files=dv/unit/irq_sync/files.f
top=tb_irq_sync

# name, seed and plusargs of each run
runs=(
  "base_1        1  +cycles=20000"
  "base_2        2  +cycles=20000"
  "lat8_stall    3  +cycles=20000 +lat=8 +stall=50"
  "lat256_rb     4  +cycles=20000 +lat=256 +rollback=600"
  "diverge_5     5  +cycles=20000 +diverge +rollback=500"
  "diverge_6     6  +cycles=20000 +diverge +rollback=400 +nmi=600"
  "split_reset   7  +cycles=20000 +split +midreset"
  "nmi_storm     8  +cycles=20000 +nmi=300 +line_idle=2000"
  "long_handler  9  +cycles=20000 +handler=40 +lat=200"
  "fast_trail   11  +cycles=20000 +stall=0 +lead_stall=40"
  "diverge_nmi  12  +cycles=30000 +diverge +rollback=300 +nmi=200"
  "wrap         10  +cycles=20000 +wrap +rollback=800"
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
mkdir -p "$build/sim"
for entry in "${runs[@]}"; do
  read -r name seed args <<< "$entry"
  log=$build/sim/$name.log
  # shellcheck disable=SC2086
  bash "$sim_run" "$build/sim/work_$name" "$files" "$top" "$seed" "+seed=$seed" $args > "$log" 2>&1
  judge "simulator $name" "$log" $?
done

# VERILATOR
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$(nproc)" \
  --top-module "$top" -f "$files" -Mdir "$build/verilator" -o sim \
  > "$build/verilator_build.log" 2>&1; then
  for entry in "${runs[@]}"; do
    read -r name seed args <<< "$entry"
    log=$build/verilator/$name.log
    # shellcheck disable=SC2086
    "$build/verilator/sim" "+verilator+seed+$seed" "+seed=$seed" $args > "$log" 2>&1
    judge "verilator $name" "$log" $?
  done
else
  failed=$((failed + 1))
  echo "FAILED verilator build, see $build/verilator_build.log"
fi

echo "irq_sync: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

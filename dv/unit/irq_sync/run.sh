#!/usr/bin/env bash
# Interrupt synchronizer unit test on the project simulator and on Verilator.
# Usage: run.sh BUILD_DIR
set -u

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR}
sim_run=${SIM_RUN:-$root/tools/sim.sh}

# name, seed and plusargs of each run of the synchronizer bench
sync_runs=(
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
  "lag8         13  +cycles=20000 +lat=8 +trail_lag=6 +cutoff +rollback=0"
  "lag16        14  +cycles=20000 +lat=16 +trail_lag=14 +cutoff +rollback=0 +line_idle=100"
  "lag8_late    16  +cycles=20000 +lat=8 +trail_lag=7 +late_cutoff +rollback=0"
  "reads8       31  +cycles=20000 +lat=8 +reads +line_idle=60 +rollback=900"
  "reads_fast   32  +cycles=20000 +lat=8 +reads +stall=0 +trail_lag=1 +line_idle=30 +rollback=0"
  "nmi_replay   21  +cycles=1000 +case=nmi_replay +nmi=0 +line_idle=0 +rollback=0 +stall=0"
  "nmi_drop     22  +cycles=1000 +case=nmi_drop +nmi=0 +line_idle=0 +rollback=0 +stall=0"
  "nmi_wfi_detect    23  +cycles=1000 +case=nmi_wfi_detect +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=200"
  "nmi_wfi_rollback  24  +cycles=1000 +case=nmi_wfi_rollback +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=200"
  "wfi_chain         25  +cycles=1000 +case=wfi_chain +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=200"
  "nmi_mret_detect   27  +cycles=1000 +case=nmi_wfi_detect +handler_wfi=1 +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=200"
  "nmi_mret_rollback 28  +cycles=1000 +case=nmi_wfi_rollback +handler_wfi=1 +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=200"
  "wake_read_detect   29  +cycles=1000 +case=wake_read_detect +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=120"
  "wake_read_rollback 30  +cycles=1000 +case=wake_read_rollback +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=120"
  "nmi_after_irq      31  +cycles=1000 +case=nmi_after_irq +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=120"
  "wake_pulse         32  +cycles=1000 +case=wake_pulse +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=32"
  "wake_pulse_masked  33  +cycles=1000 +case=wake_pulse_masked +nmi=0 +line_idle=0 +rollback=0 +stall=0 +lat=32"
)

# directed cases of the replay bench, with the recovery sequencer
replay_runs=(
  "far            1  +case=far"
  "far_detect     1  +case=far_detect"
  "asleep         1  +case=asleep"
  "asleep_detect  1  +case=asleep_detect"
  "slow_read      1  +case=slow_read"
  "read_miss      1  +case=read_miss"
  "nmi_idle       1  +case=nmi_idle"
  "halt_wake      1  +case=halt_wake"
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

# bench TOP FILELIST RUN...
bench() {
  local top=$1 files=$2
  shift 2
  local entry name seed args log

  # PROJECT SIMULATOR
  mkdir -p "$build/sim"
  for entry in "$@"; do
    read -r name seed args <<< "$entry"
    log=$build/sim/${top}_$name.log
    # shellcheck disable=SC2086
    bash "$sim_run" "$build/sim/work_${top}_$name" "$files" "$top" "$seed" "+seed=$seed" $args \
      > "$log" 2>&1
    judge "simulator $top $name" "$log" $?
  done

  # VERILATOR
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$(nproc)" \
    --top-module "$top" -f "$files" -Mdir "$build/verilator_$top" -o sim \
    > "$build/verilator_$top.log" 2>&1; then
    for entry in "$@"; do
      read -r name seed args <<< "$entry"
      log=$build/verilator_$top/$name.log
      # shellcheck disable=SC2086
      "$build/verilator_$top/sim" "+verilator+seed+$seed" "+seed=$seed" $args > "$log" 2>&1
      judge "verilator $top $name" "$log" $?
    done
  else
    failed=$((failed + 1))
    echo "FAILED verilator build of $top, see $build/verilator_$top.log"
  fi
}

bench tb_irq_sync dv/unit/irq_sync/files.f "${sync_runs[@]}"
bench tb_irq_replay dv/unit/irq_sync/files_replay.f "${replay_runs[@]}"

echo "irq_sync: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

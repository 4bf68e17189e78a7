#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR [SEED ...]
# SIM_RUN is the simulation command of the tool bindings (WORK_DIR FILE_LIST TOP SEED [ARGS]).
# SIM_RANDOM_START holds the arguments, ending with the module option, that start the named
# module from a random state; without it that run cannot be made and counts as failed.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR [SEED ...]}
shift
seeds=("$@")
if [ ${#seeds[@]} -eq 0 ]; then
  seeds=(1 2 3 4)
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)
files="$build/store_buf_tb.f"
{
  echo "$root/rtl/hlsc_pkg.sv"
  for f in "$root"/rtl/hlsc_*_if.sv; do echo "$f"; done
  echo "$root/rtl/hlsc_store_buf_merge.sv"
  echo "$root/rtl/hlsc_store_buf.sv"
  echo "$root/rtl/chk/hlsc_store_buf_chk.sv"
  echo "$root/rtl/chk/hlsc_store_buf_bind.sv"
  echo "$root/rtl/chk/hlsc_store_buf_proof_chk.sv"
  echo "$root/rtl/chk/hlsc_store_buf_proof_bind.sv"
  echo "$here/tb_store_buf.sv"
} >"$files"

passed=0
failed=0

record() {
  local name=$1 rc=$2 log=$3
  if [ "$rc" -eq 0 ] && grep -q "store_buf: 1 passed, 0 failed" "$log"; then
    passed=$((passed + 1))
    echo "pass  $name"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (see $log)"
  fi
}

# SIMULATOR
read -r -a sim <<<"${SIM_RUN:-bash $root/tools/sim.sh}"
for seed in "${seeds[@]}"; do
  log="$build/sim_seed$seed.log"
  "${sim[@]}" "$build/sim" "$files" tb_store_buf "$seed" +seed="$seed" >"$log" 2>&1
  record "simulator seed $seed" $? "$log"
done

log="$build/sim_random_start.log"
if [ -n "${SIM_RANDOM_START:-}" ]; then
  read -r -a random_start <<<"$SIM_RANDOM_START"
  "${sim[@]}" "$build/sim" "$files" tb_store_buf "${seeds[0]}" "${random_start[@]}" \
    hlsc_store_buf >"$log" 2>&1
  record "simulator from a random state" $? "$log"
else
  echo "SIM_RANDOM_START is not set" >"$log"
  record "simulator from a random state" 1 "$log"
fi

# VERILATOR
obj="$build/verilator"
log="$build/verilator_build.log"
if verilator --binary --timing --assert --timescale 1ns/1ps -f "$files" \
  --top-module tb_store_buf -Mdir "$obj" -j 0 >"$log" 2>&1; then
  for seed in "${seeds[@]}"; do
    log="$build/verilator_seed$seed.log"
    "$obj/Vtb_store_buf" +verilator+seed+"$seed" +seed="$seed" >"$log" 2>&1
    record "verilator seed $seed" $? "$log"
  done
else
  record "verilator build" 1 "$log"
fi

echo "store_buf: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Run one simulation:
#   sim.sh [--netlist FILE [--random-cells SEED]] WORK_DIR FILELIST TOP SEED [PLUSARGS...]
# SIM_CACHE names a cache folder that runs of one file list share. With --netlist the file
# is a gate-level netlist on the kit's cell models, which run from X with their timing off.
# --random-cells draws the start of the cells' registers instead (-initreg), which runs at
# full speed where --two-state does not.
# Two words of the test list are taken here rather than passed on as plusargs:
# +random_start=MODULE starts every flop of MODULE from a random two-state value drawn from
# SEED (--two-state), and +param=NAME=VALUE overrides a parameter of the top (-G).
set -euo pipefail
netlist_args=()
start_args=()
while [[ ${1:-} == --* ]]; do
  case $1 in
    --netlist)
      netlist_args=(-nospecify "$2")
      shift 2
      ;;
    --random-cells)
      start_args=(-initreg "random:$2")
      shift 2
      ;;
    *)
      echo "sim.sh: unknown option $1" >&2
      exit 2
      ;;
  esac
done
work=$1
filelist=$2
top=$3
seed=$4
shift 4
cache=${SIM_CACHE:-$work/cache}
mkdir -p "$work" "$cache"
run_args=()
for word in "$@"; do
  case $word in
    +random_start=*)
      start_args+=(--two-state="random:$seed" --two-state-module "${word#+random_start=}")
      ;;
    +param=*)
      run_args+=("-G${word#+param=}")
      ;;
    *)
      run_args+=("$word")
      ;;
  esac
done
exec poppy sim --cache "$cache" -f "$filelist" "${netlist_args[@]}" "${start_args[@]}" \
  --top "$top" --seed "$seed" "${run_args[@]}"

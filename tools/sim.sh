#!/usr/bin/env bash
# Run one simulation: sim.sh WORK_DIR FILELIST TOP SEED [PLUSARGS...]
set -euo pipefail
work=$1
filelist=$2
top=$3
seed=$4
shift 4
mkdir -p "$work"
exec poppy sim --cache "$work/cache" -f "$filelist" --top "$top" --seed "$seed" "$@"

#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-${TMPDIR:-/tmp}/hlsc_model}
limit=${MODEL_TIMEOUT:-300}
models=("$@")
[ ${#models[@]} -gt 0 ] || models=(lsc_msg lsc_pipe)

command -v rumur >/dev/null || { echo "rumur not found (apt package rumur)" >&2; exit 2; }
mkdir -p "$build"

status=0
for m in "${models[@]}"; do
  src=$here/$m.m
  [ -f "$src" ] || { echo "$m: no such model" >&2; status=1; continue; }
  rumur --output "$build/$m.c" "$src"
  cc -O2 -mcx16 -o "$build/$m" "$build/$m.c" -lpthread
  start=$(date +%s)
  set +e
  timeout "$limit" "$build/$m" >"$build/$m.log" 2>&1
  rc=$?
  set -e
  secs=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$m.log" | tail -1)
  if [ $rc -eq 124 ]; then
    echo "$m: TIMEOUT after ${limit} s (a failure)"; status=1
  elif [ $rc -ne 0 ] || ! grep -q 'No error found' "$build/$m.log"; then
    echo "$m: FAIL ($states, ${secs} s), see $build/$m.log"; status=1
  else
    echo "$m: PASS ($states, ${secs} s)"
  fi
done
exit $status

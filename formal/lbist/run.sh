#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR [JOBS]
# Runs every task of every logic BIST proof in this folder, all at once or JOBS at a time, and
# prints one line per task. A task that fails, times out or ends undecided fails the run.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?usage: run.sh BUILD_DIR [JOBS]}
limit=${2:-0}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Yosys's ABC hangs with a long TMPDIR
export TMPDIR=/tmp

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL  sby not found, no proof ran"
  exit 1
fi

# Each task has a work folder of its own, which also holds its own status database
names=()
pids=()
for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$sby_file" | awk '{print $1}')
  for task in $tasks; do
    while [ "$limit" -gt 0 ] && [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
      wait -n
    done
    rm -rf "${build:?}/${name}_$task" "$build/${name}_$task.time" "$build/${name}_$task.rc"
    (
      start=$SECONDS
      cd "$here" && sby -f -d "$build/${name}_$task" "$sby_file" "$task"
      rc=$?
      echo $((SECONDS - start)) >"$build/${name}_$task.time"
      echo $rc >"$build/${name}_$task.rc"
      exit $rc
    ) >"$build/${name}_$task.log" 2>&1 &
    names+=("${name}_$task")
    pids+=($!)
  done
done

# The exit code is read from the file, because a task that ended while the job limit was
# waiting has already been reaped.
passed=0
failed=0
for i in "${!pids[@]}"; do
  wait "${pids[$i]}" 2>/dev/null
  dir="$build/${names[$i]}"
  rc=$(cat "$dir.rc" 2>/dev/null || echo 1)
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo NONE)
  took=$(cat "$dir.time" 2>/dev/null || echo 0)
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    passed=$((passed + 1))
    printf 'PASS  %-22s %5ds\n' "${names[$i]}" "$took"
  else
    failed=$((failed + 1))
    printf 'FAIL  %-22s %5ds  %s (see %s)\n' "${names[$i]}" "$took" "$status" \
      "$build/${names[$i]}.log"
  fi
done

echo "formal-lbist: $passed passed, $failed failed, ${SECONDS}s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

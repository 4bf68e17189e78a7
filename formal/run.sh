#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR [JOBS]
# Runs every task of every proof in this folder, all at once, JOBS at a time, or as many as
# the jobserver of a calling make -j allows. A proof that
# fails, times out or ends undecided fails the run.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?usage: run.sh BUILD_DIR [JOBS]}
limit=${2:-0}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Yosys's ABC hangs with a long TMPDIR
export TMPDIR=/tmp

passed=0
failed=0
known=0

# Tasks start longest first, by the times of the last run in this build folder, or else by
# the times in durations.txt. A task that neither names starts last.
order=()
while read -r _ name sby_file task; do
  order+=("$name $sby_file $task")
done < <(
  for sby_file in "$here"/*.sby; do
    name=$(basename "$sby_file" .sby)
    tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$sby_file" | awk '{print $1}')
    for task in $tasks; do
      took=$(cat "$build/${name}_$task.time" 2>/dev/null ||
        awk -v t="${name}_$task" '$1 == t {print $2}' "$here/durations.txt" 2>/dev/null)
      echo "${took:-0} $name $sby_file $task"
    done
  done | sort -s -k1,1nr
)

# Under make -j the tasks share make's jobserver. The core that make gave this script goes
# into the pool as one more token, every task waits for a token and hands it back when it
# ends, and the script takes one token out again before it ends.
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
jobserver=
if [ -n "$fifo" ] && [ -p "$fifo" ] && exec {jobserver}<>"$fifo"; then
  printf '+' >&"$jobserver"
else
  jobserver=
fi

# Every task runs in its own work folder, which also holds its own status database. A shared
# --prefix would give the tasks of one file one database, and concurrent tasks race on it.
names=()
pids=()
for entry in "${order[@]}"; do
  read -r name sby_file task <<<"$entry"
  while [ "$limit" -gt 0 ] && [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
    wait -n
  done
  token=
  [ -n "$jobserver" ] && read -r -N 1 -u "$jobserver" token
  rm -rf "${build:?}/${name}_$task" "$build/${name}_$task.time" "$build/${name}_$task.rc"
  (
    start=$SECONDS
    cd "$here" && sby -f -d "$build/${name}_$task" "$sby_file" "$task"
    rc=$?
    echo $((SECONDS - start)) >"$build/${name}_$task.time"
    echo $rc >"$build/${name}_$task.rc"
    [ -n "$token" ] && printf '%s' "$token" >&"$jobserver"
    exit $rc
  ) >"$build/${name}_$task.log" 2>&1 &
  names+=("${name}_$task")
  pids+=($!)
done

# The exit code is read from the file, because a task that ended while the job limit was
# waiting has already been reaped.
for i in "${!pids[@]}"; do
  wait "${pids[$i]}" 2>/dev/null
  dir="$build/${names[$i]}"
  rc=$(cat "$dir.rc" 2>/dev/null || echo 1)
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo NONE)
  took=$(cat "$dir.time" 2>/dev/null || echo 0)
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    passed=$((passed + 1))
    printf 'pass  %-24s %5ds\n' "${names[$i]}" "$took"
  elif grep -q "^${names[$i]} " "$here/known_failing.txt" 2>/dev/null; then
    known=$((known + 1))
    printf 'KNOWN %-24s %5ds  %s (see %s)\n' "${names[$i]}" "$took" "$status" \
      "$build/${names[$i]}.log"
  else
    failed=$((failed + 1))
    printf 'FAIL  %-24s %5ds  %s (see %s)\n' "${names[$i]}" "$took" "$status" \
      "$build/${names[$i]}.log"
  fi
done

[ -n "$jobserver" ] && read -r -N 1 -u "$jobserver" _

echo "formal: $passed passed, $failed failed, $known known failing, ${SECONDS}s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

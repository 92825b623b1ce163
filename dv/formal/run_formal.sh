#!/bin/sh
# Runs every SymbiYosys task in dv/formal and fails unless each one passed
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=$(cd "$here/../.." && pwd)/build/formal
jobs=${FORMAL_JOBS:-$(nproc 2>/dev/null || echo 4)}
# a backstop only, each task keeps the timeout of its .sby file
limit=${FORMAL_TIMEOUT:-3000}
mkdir -p "$build"

# one "file task" pair per line; task "-" for a file without tasks
all_tasks() {
  for sby in "$here"/*.sby; do
    [ -e "$sby" ] || continue
    name=$(basename "$sby" .sby)
    tasks=$(awk '
      /^\[/ { in_tasks = ($0 ~ /^\[tasks\]/); next }
      in_tasks {
        sub(/#.*/, ""); sub(/:.*/, "")
        if (NF > 0) print $1
      }' "$sby")
    if [ -z "$tasks" ]; then
      echo "$name -"
    else
      for task in $tasks; do echo "$name $task"; done
    fi
  done
}

# Longest first, by the seconds of the last run in build/formal, or by the
# task's timeout when it has not run here yet
list_tasks() {
  all_tasks | while read -r name task; do
    secs=$(awk -v n="$name" -v t="$task" '$1 == n && $2 == t { s = $3 } END { print s }' \
      "$build/durations.txt" 2>/dev/null)
    if [ -z "$secs" ]; then
      secs=$(sed -n 's/^timeout[ \t]*\([0-9]*\).*/\1/p' "$here/$name.sby" | head -n 1)
    fi
    echo "${secs:-0} $name $task"
  done | sort -k1,1nr -s | cut -d' ' -f2-
}

# runs one task, prints its line and leaves a result file
run_task() {
  name=$1
  task=$2
  if [ "$task" = "-" ]; then
    dir=$build/$name
    set -- "$name.sby"
  else
    dir=$build/${name}_$task
    set -- "$name.sby" "$task"
  fi
  start=$(date +%s)
  cd "$here" || exit 1
  timeout "$limit" sby -f -d "$dir" "$@" > "$dir.log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
  # CPU seconds of the solver processes, user and system. times must run in
  # this shell, because a subshell has no children of its own.
  times > "$dir.times"
  cpu=$(awk 'NR == 2 {
    n = 0
    for (i = 1; i <= 2; i++) { split($i, t, "m"); n += t[1] * 60 + t[2] }
    printf "%d", n + 0.5 }' "$dir.times")
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir.log" | tail -n 1)
  if [ "$rc" -eq 124 ]; then
    status=TIMEOUT
  fi
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    result=pass
  else
    result=FAIL
  fi
  engine=$(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned.*/\1/p' "$dir.log" | head -n 1)
  mode=$(awk '$1 == "mode" { m = $2 } $1 == "depth" { d = " depth " $2 }
    $1 == "skip" { k = " from step " $2 } END { print m d k }' "$dir/config.sby" 2>/dev/null)
  line=$(printf '%-20s %-10s %-5s %-8s %5d s %5d s CPU  %s, %s' "$name" "$task" "$result" \
    "${status:-none}" "$secs" "${cpu:-0}" "${mode:-no mode}" "${engine:-no engine result}")
  echo "$line"
  echo "$result $line" > "$build/${name}_$task.result"
  echo "$name $task $secs ${cpu:-0}" > "$build/${name}_$task.secs"
}

if [ "${1:-}" = "--task" ]; then
  shift
  run_task "$@"
  exit 0
fi

rm -f "$build"/*.result "$build"/*.secs
begin=$(date +%s)
list_tasks | xargs -P "$jobs" -L 1 "$0" --task
total=$(($(date +%s) - begin))
cat "$build"/*.secs > "$build/durations.new" 2>/dev/null && mv "$build/durations.new" "$build/durations.txt"

count=$(cat "$build"/*.result 2>/dev/null | wc -l)
failed=$(grep -c '^FAIL' "$build"/*.result 2>/dev/null | awk -F: '{ n += $NF } END { print n + 0 }')
expected=$(list_tasks | wc -l)
if [ "$count" -ne "$expected" ]; then
  failed=$((failed + expected - count))
fi
if [ "$expected" -eq 0 ]; then
  echo "formal: no task found in $here"
  exit 1
fi
cpu=$(awk '{ n += $4 } END { print n + 0 }' "$build/durations.txt" 2>/dev/null)
printf 'formal: %d tasks, %d passed, %d failed, %d s with %d jobs, %d s CPU\n' \
  "$expected" "$((expected - failed))" "$failed" "$total" "$jobs" "${cpu:-0}"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
set -u
build=$1
shift
limit=${FORMAL_TIMEOUT:-1800}
status=0
for task in "$@"; do
  mkdir -p "$build"
  if timeout "$limit" sby -f -d "$build/$task" "dv/formal/$task.sby" > "$build/$task.log" 2>&1 &&
      grep -q "DONE (PASS, rc=0)" "$build/$task.log"; then
    echo "PASS formal.$task ($(grep -o 'successful proof by [a-z-]*' "$build/$task.log"))"
  else
    grep -E "summary|DONE" "$build/$task.log" | tail -5
    echo "FAIL formal.$task"
    status=1
  fi
done
exit $status

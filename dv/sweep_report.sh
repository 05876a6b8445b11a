#!/bin/sh
# Failing seeds of a sweep: sweep_report.sh OUT CASE/SEED...
out=$1
shift

passed=0
failed=0
for run in "$@"; do
  dir=$out/$run
  if [ -f "$dir/result" ]; then
    outcome=$(cat "$dir/result")
  else
    outcome="no result"
  fi
  if [ "$outcome" = pass ]; then
    passed=$((passed + 1))
    continue
  fi
  failed=$((failed + 1))
  first=""
  if [ -f "$dir/run.log" ]; then
    first=$(grep -m 1 -E '^ERROR|%Error|%Fatal|Assertion failed' "$dir/run.log")
    [ -n "$first" ] || first=$(tail -n 1 "$dir/run.log")
  fi
  echo "FAIL  ${run%/*} seed ${run##*/} ($outcome): $first"
done

echo "sweep: $passed passed, $failed failed, of $# runs"
[ "$#" -gt 0 ] && [ "$failed" -eq 0 ]

#!/bin/sh
# Figures of a performance sweep: perf_sweep_report.sh OUT CASE/SEED...
out=$1
shift

status=0
cases=$(for run in "$@"; do echo "${run%/*}"; done | awk '!seen[$0]++')
for case in $cases; do
  echo "$case"
  runs=0
  logs=""
  for run in "$@"; do
    [ "${run%/*}" = "$case" ] || continue
    runs=$((runs + 1))
    dir=$out/$run
    logs="$logs $dir/run.log"
    outcome=$(cat "$dir/result" 2>/dev/null || echo "no result")
    [ "$outcome" = pass ] && continue
    status=1
    first=$(grep -m 1 -E '^ERROR|%Error|%Fatal|Assertion failed|missed$' "$dir/run.log" 2>/dev/null)
    echo "  run from seed ${run##*/}: $outcome${first:+: $first}"
  done
  cat $logs 2>/dev/null | awk -v runs="$runs" '
    /placement [0-9]+: weaker link busy/ || /address set [0-9]+: weaker link/ {
      kind = ($3 == "placement") ? "placement" : "set"
      seed = (kind == "placement") ? $4 : $5
      sub(/:$/, "", seed)
      for (i = 1; i <= NF; ++i) if ($i ~ /%,?$/) { value = $i; break }
      sub(/%,?$/, "", value)
      printf "  %s %s: %s%%\n", kind, seed, value
      ++measured
      if (measured == 1 || value + 0 < worst) { worst = value + 0; worst_seed = seed; worst_kind = kind }
      values[measured] = value + 0
      next
    }
    /^figure:/ && match($0, /target >= [0-9.]+%/) { target = substr($0, RSTART + 10, RLENGTH - 11) + 0; next }
    /^wall time:/ { wall += $3 }
    /^cycles:/ { cycles += $2 }
    END {
      if (!measured) { print "  nothing measured"; exit 1 }
      under = 0
      for (i = 1; i <= measured; ++i) if (target && values[i] < target) ++under
      printf "  worst %.2f%% (%s %s) of %d measured in %d runs, %d under the target of %s%%, %d cycles, %d s\n", \
        worst, worst_kind, worst_seed, measured, runs, under, target ? target : "(not found)", cycles, wall
      if (!target || worst < target) exit 1
    }' || status=1
done
exit $status

#!/bin/sh
# Tally of a test run: tally.sh KNOWN_FAILING_LIST NAME=DIR...
known_list=$1
shift

known_reason() {
  [ -f "$known_list" ] || return 1
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' "$known_list"
}

passed=0
failed=0
unexpected=0
for entry in "$@"; do
  name=${entry%%=*}
  dir=${entry#*=}
  if [ -f "$dir/result" ]; then
    outcome=$(cat "$dir/result")
    detail="$outcome, $dir/run.log"
  else
    outcome=none
    detail="not run, as its build failed"
  fi
  if [ "$outcome" = pass ]; then
    passed=$((passed + 1))
    if reason=$(known_reason "$name"); then
      echo "PASS        $name (listed as known failing: $reason)"
    else
      echo "PASS        $name"
    fi
  else
    failed=$((failed + 1))
    if reason=$(known_reason "$name"); then
      echo "KNOWN FAIL  $name ($detail): $reason"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL        $name ($detail)"
    fi
  fi
  # Measured figures of the test
  if [ -f "$dir/run.log" ]; then
    grep '^figure:' "$dir/run.log" | sed 's/^/            /'
  fi
done

if [ -f "$known_list" ]; then
  for listed in $(awk '!/^[[:space:]]*(#|$)/ { print $1 }' "$known_list"); do
    case " $* " in
      *" $listed="*) ;;
      *) echo "note: $known_list names $listed, which is not a registered test" ;;
    esac
  done
fi

if [ $# -eq 0 ]; then
  echo "no tests are registered"
  unexpected=1
fi
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]

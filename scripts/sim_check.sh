#!/usr/bin/env bash
# Run one simulation and judge it
# Usage: sim_check.sh NAME LOG SECONDS COMMAND...
set -u

name=$1
log=$2
limit=$3
shift 3
mkdir -p "$(dirname "$log")"

# Run with a time limit, once a job slot is free, keeping the whole transcript
"$(dirname "$0")/slot.sh" timeout "$limit" "$@" >"$log" 2>&1
status=$?

# Pass only on a clean exit with the testbench's PASS line
if [ "$status" -eq 124 ]; then
  reason="timed out after ${limit} s"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
elif ! grep -q '^PASS ' "$log"; then
  reason="no PASS line"
else
  echo "PASS $name"
  exit 0
fi

echo "FAIL $name ($reason, log in $log)"
grep -m 3 -iE 'fatal|error' "$log" | sed 's/^/    /'
exit 1

#!/usr/bin/env bash
# Run every unit test and every listed top-level test
# Usage: run_tests.sh MAKE_COMMAND [JOBS]
set -u

make_cmd=${1:-make}
jobs=${2:-$(nproc)}
results=${TEST_RESULTS:-build/test-results}

# Keep the last run's times, which order this run
history=$(mktemp)
trap 'rm -f "$history"' EXIT
[ -f "$results/times.txt" ] && cp "$results/times.txt" "$history"
rm -rf "$results"
mkdir -p "$results"

# Run one make target, leave its verdict in the results folder and note its CPU seconds
# CPU time leaves out any wait for a shared job slot.
run_one() {
  local name=$1
  shift
  local log=$results/$name.out
  local TIMEFORMAT='%U %S'
  local status user system cpu
  { time $make_cmd -s --no-print-directory "$@" >"$log" 2>&1; } 2>"$results/$name.time"
  status=$?
  read -r user system <"$results/$name.time"
  cpu=$(awk -v user="${user:-0}" -v kernel="${system:-0}" 'BEGIN { printf "%.0f", user + kernel }')
  echo "$name $cpu" >>"$results/times.txt"
  if [ "$status" -eq 0 ]; then
    echo "PASS $name" >"$results/$name.pass"
    echo "PASS $name ($cpu s CPU)"
  elif grep -q "^FAIL " "$log"; then
    sed -n '/^FAIL /,$p' "$log" | grep -v '^make' | tee "$results/$name.fail"
  else
    { echo "FAIL $name (could not run)"; tail -n 3 "$log" | sed 's/^/    /'; } \
      | tee "$results/$name.fail"
  fi
}
export -f run_one
export make_cmd results

# Collect the jobs: unit tests, then top-level tests (name seed [build])
list=$results/jobs.txt
echo "model-check model-check" >"$list"
for file in dv/unit/*/tb.f; do
  [ -e "$file" ] || continue
  unit=$(basename "$(dirname "$file")")
  echo "unit-$unit unit-$unit" >>"$list"
done
if [ -f dv/tests/tests.txt ]; then
  while read -r test seed variant rest; do
    case "$test" in '' | '#'*) continue ;; esac
    variant=${variant:-soft}
    if [ -z "$seed" ]; then
      echo "FAIL top-$test (no seed in dv/tests/tests.txt)" | tee "$results/top-$test.fail"
      continue
    fi
    echo "top-$test-$seed-$variant top TEST=$test SEED=$seed VARIANT=$variant" >>"$list"
  done <dv/tests/tests.txt
else
  echo "FAIL top (no test list in dv/tests/tests.txt)" | tee "$results/top.fail"
fi

# Start the tests that took the most CPU time in the last run first, so that no long test is left
# to run alone
ordered=$results/order.txt
awk 'FILENAME == ARGV[1] { seconds[$1] = $2; next } { print (($1 in seconds) ? seconds[$1] : 1e6), $0 }' \
  "$history" "$list" | sort -s -k1,1nr | cut -d' ' -f2- >"$ordered"

# Run them side by side
echo "running $(wc -l <"$list") tests, $jobs at a time"
xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$ordered"

# Count, leaving known failures out of the verdict
passed=$(find "$results" -name '*.pass' | wc -l)
failed=0
known=0
for file in "$results"/*.fail; do
  [ -e "$file" ] || continue
  name=$(basename "$file" .fail)
  if [ -f dv/tests/known_failures.txt ] && grep -qx "$name" dv/tests/known_failures.txt; then
    known=$((known + 1))
    echo "known failure: $name"
  else
    failed=$((failed + 1))
  fi
done
[ "$known" -eq 0 ] || echo "$known known failures listed in dv/tests/known_failures.txt"
echo "$passed passed, $((failed + known)) failed"
[ "$failed" -eq 0 ]

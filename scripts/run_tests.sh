#!/usr/bin/env bash
# Run every unit test and every listed top-level test
# Usage: run_tests.sh MAKE_COMMAND [JOBS]
set -u

make_cmd=${1:-make}
jobs=${2:-$(nproc)}
results=${TEST_RESULTS:-build/test-results}
rm -rf "$results"
mkdir -p "$results"

# Run one make target and leave its verdict in the results folder
run_one() {
  local name=$1
  shift
  local output status
  output=$($make_cmd -s --no-print-directory "$@" 2>&1)
  status=$?
  if [ "$status" -eq 0 ]; then
    echo "PASS $name" | tee "$results/$name.pass"
  elif echo "$output" | grep -q "^FAIL "; then
    echo "$output" | sed -n '/^FAIL /,$p' | grep -v '^make' | tee "$results/$name.fail"
  else
    { echo "FAIL $name (could not run)"; echo "$output" | tail -n 3 | sed 's/^/    /'; } \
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

# Run them side by side
echo "running $(wc -l <"$list") tests, $jobs at a time"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$list"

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

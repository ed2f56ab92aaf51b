#!/usr/bin/env bash
# =============================================================================
# run_list.sh : runs every line of the chip test list
# =============================================================================
# Usage: run_list.sh LIST BUILD_DIR JOBS
# A line is "test seed expectation". An xfail test is a known issue: it is run
# and reported, and its failure does not fail the list.
set -uo pipefail

list="$1"
build="$2"
jobs="$3"
logs="$build/runs"
mkdir -p "$logs"

run_one() {
  local test="$1" seed="$2" expect="$3"
  local log="$logs/$test-$seed.log"
  local mark=""
  [ "$expect" = xfail ] && mark=" (known issue)"
  if timeout 900 "$build/Vtb_chip" "+test=$test" "+seed=$seed" > "$log" 2>&1; then
    echo "PASS $test $seed$mark"
  else
    echo "FAIL $test $seed$mark: $(grep -m1 -E '^FAIL|Error|Assertion' "$log" | cut -c1-200)"
  fi
}
export -f run_one
export logs build

grep -v -E '^\s*(#|$)' "$list" | awk '{ print $1, $2, $3 }' > "$logs/runs.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/runs.txt" | sort > "$logs/summary.txt"
cat "$logs/summary.txt"

runs=$(grep -c . "$logs/runs.txt")
passed=$(grep -c '^PASS' "$logs/summary.txt")
failed=$(grep '^FAIL' "$logs/summary.txt" | grep -c -v 'known issue')
known=$(grep '^FAIL' "$logs/summary.txt" | grep -c 'known issue')
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ $((passed + known)) = "$runs" ] && [ "$runs" -gt 0 ]

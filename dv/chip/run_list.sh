#!/usr/bin/env bash
# =============================================================================
# run_list.sh : runs every line of the chip test list
# =============================================================================
# Usage: run_list.sh LIST BUILD JOBS
# A line is "test seed build harts expectation". Build is hyp or native, and
# harts is 2, 4 or both, naming the model build/chip_hN (HYP) or
# build/chip_native_hN. An xfail test is a known issue: it is run and reported,
# and its failure does not fail the list.
set -uo pipefail

list="$1"
build="$2"
jobs="$3"
logs="$build/chip_runs"
mkdir -p "$logs"

run_one() {
  local model="$1" test="$2" seed="$3" expect="$4"
  local log="$logs/$model-$test-$seed.log"
  local mark=""
  local start=$SECONDS
  [ "$expect" = xfail ] && mark=" (known issue)"
  if timeout 900 "$build/$model/Vtb_chip" "+test=$test" "+seed=$seed" > "$log" 2>&1; then
    echo "PASS $model $test $seed$mark, $((SECONDS - start)) s"
  else
    local reason
    reason=$(grep -m1 -E '^FAIL|Error|Assertion' "$log" || tail -1 "$log")
    echo "FAIL $model $test $seed$mark, $((SECONDS - start)) s: $(echo "$reason" | cut -c1-200)"
  fi
}
export -f run_one
export logs build

grep -v -E '^\s*(#|$)' "$list" \
  | awk '{ prefix = ($3 == "native") ? "chip_native_h" : "chip_h"
           if ($4 == "both") { print prefix 2, $1, $2, $5; print prefix 4, $1, $2, $5 }
           else { print prefix $4, $1, $2, $5 } }' > "$logs/runs.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/runs.txt" | sort > "$logs/summary.txt"
cat "$logs/summary.txt"

runs=$(grep -c . "$logs/runs.txt")
passed=$(grep -c '^PASS' "$logs/summary.txt")
failed=$(grep '^FAIL' "$logs/summary.txt" | grep -c -v 'known issue')
known=$(grep '^FAIL' "$logs/summary.txt" | grep -c 'known issue')
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ $((passed + known)) = "$runs" ] && [ "$runs" -gt 0 ]

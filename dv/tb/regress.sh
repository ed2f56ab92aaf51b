#!/usr/bin/env bash
# =============================================================================
# regress.sh : runs every line of the regression list
# =============================================================================
# Usage: regress.sh LIST BUILD JOBS
# A list line is "test seed build expectation", where build is hyp, native or
# both, and expectation is pass or xfail. An xfail test is a known issue: it
# is run and reported, and its failure does not fail the regression.
set -uo pipefail

list="$1"
build="$2"
jobs="$3"
logs="$build/regress"
mkdir -p "$logs"

run_one() {
  local variant="$1" test="$2" seed="$3" expect="$4"
  local log="$logs/$variant-$test-$seed.log"
  local mark=""
  [ "$expect" = xfail ] && mark=" (known issue)"
  if timeout 600 "$build/tb_$variant/Vpt_top" "+test=$test" "+seed=$seed" > "$log" 2>&1; then
    echo "PASS $variant $test $seed$mark"
  else
    echo "FAIL $variant $test $seed$mark: $(grep -m1 -E '^FAIL|Error|Assertion' "$log" | cut -c1-160)"
  fi
}
export -f run_one
export logs build

grep -v -E '^\s*(#|$)' "$list" \
  | awk '{ if ($3 == "both") { print "hyp", $1, $2, $4; print "native", $1, $2, $4 }
           else { print $3, $1, $2, $4 } }' > "$logs/runs.txt"

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/runs.txt" | sort > "$logs/summary.txt"
cat "$logs/summary.txt"

runs=$(grep -c . "$logs/runs.txt")
passed=$(grep -c '^PASS' "$logs/summary.txt")
failed=$(grep '^FAIL' "$logs/summary.txt" | grep -c -v 'known issue')
known=$(grep '^FAIL' "$logs/summary.txt" | grep -c 'known issue')
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ $((passed + known)) = "$runs" ] && [ "$runs" -gt 0 ]

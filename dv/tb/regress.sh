#!/usr/bin/env bash
# =============================================================================
# regress.sh : runs every line of the regression list
# =============================================================================
# Usage: regress.sh LIST BUILD JOBS [FOUR_HARTS]
# A list line is "test seed build expectation", where build is hyp, native or
# both, and expectation is pass or xfail. An xfail test is a known issue: it
# is run and reported, and its failure does not fail the regression. The
# tests named in FOUR_HARTS run on the 4-hart models tb_hyp_h4 and
# tb_native_h4, the others on tb_hyp and tb_native.
set -uo pipefail

list="$1"
build="$2"
jobs="$3"
four="${4:-}"
logs="$build/regress"
long="$(dirname "$0")/../tests/cases/long_runs.txt"
mkdir -p "$logs"

for file in "$list" "$long" $four; do
  [ -r "$file" ] || { echo "cannot read $file"; exit 1; }
done

run_one() {
  local variant="$1" test="$2" seed="$3" expect="$4"
  local log="$logs/$variant-$test-$seed.log"
  local mark="" cpu status times
  local start=$SECONDS TIMEFORMAT=%1U
  [ "$expect" = xfail ] && mark=" (known issue)"
  # The wall limit leaves room for the eight-cluster runs, which share the
  # cores with this list in make test, so a run of 400 s of CPU can take
  # three times as long. The cycle watchdog is the test's own limit.
  cpu=$({ time timeout 1800 "$build/tb_$variant/Vpt_top" "+test=$test" "+seed=$seed" > "$log" 2>&1; } 2>&1)
  status=$?
  times="$((SECONDS - start)) s, $cpu s CPU"
  if [ "$status" = 0 ]; then
    echo "PASS $variant $test $seed$mark, $times"
  else
    echo "FAIL $variant $test $seed$mark, $times: $(grep -m1 -E '^FAIL|Error|Assertion' "$log" | cut -c1-160)"
  fi
}
export -f run_one
export logs build

# Lines of a file without comments and blank lines
names() { grep -h -v -E '^\s*(#|$)' "$@"; }

# One run per line: model, test, seed, expectation
names "$list" \
  | awk -v four="$([ -n "$four" ] && names "$four" | awk '{ print $1 }' | tr '\n' ' ')" '
      BEGIN { count = split(four, tests, " "); for (i = 1; i <= count; ++i) small[tests[i]] = 1 }
      { suffix = ($1 in small) ? "_h4" : ""
        if ($3 == "both") { print "hyp" suffix, $1, $2, $4; print "native" suffix, $1, $2, $4 }
        else { print $3 suffix, $1, $2, $4 } }' > "$logs/runs.txt"

# The runs of long_runs.txt are queued first, in its order, and the others
# follow in list order, so that no long run starts near the end
names "$long" > "$logs/long.txt"
awk 'FILENAME == ARGV[1] { rank[$1 " " $2 " " $3] = FNR; next }
     { build = $1; sub(/_h4$/, "", build); key = $2 " " $3 " " build
       print (key in rank ? rank[key] : 1000000 + FNR), $0 }' "$logs/long.txt" "$logs/runs.txt" \
  | sort -n -k1,1 | cut -d' ' -f2- > "$logs/queue.txt"

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/queue.txt" | sort > "$logs/summary.txt"
cat "$logs/summary.txt"

runs=$(grep -c . "$logs/runs.txt")
passed=$(grep -c '^PASS' "$logs/summary.txt")
failed=$(grep '^FAIL' "$logs/summary.txt" | grep -c -v 'known issue')
known=$(grep '^FAIL' "$logs/summary.txt" | grep -c 'known issue')
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ $((passed + known)) = "$runs" ] && [ "$runs" -gt 0 ]

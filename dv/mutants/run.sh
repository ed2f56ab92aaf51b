#!/usr/bin/env bash
# =============================================================================
# run.sh : applies each mutant to a copy and runs its test
# =============================================================================
# Usage: run.sh TEST...
# Runs every row of mutants.tsv whose test is named, MUTANT_JOBS at a time. A
# mutant is killed when its test fails, the cycle watchdog included. A copy that
# does not build, or a run that reaches MUTANT_TIMEOUT seconds of wall clock, is
# no kill: it is reported and fails the run.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="$here/mutants.tsv"
waivers="$here/waivers.tsv"
work="$root/build/mutants"
jobs="${MUTANT_JOBS:-4}"
limit="${MUTANT_TIMEOUT:-300}"
mkdir -p "$work"

fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" "$1/"
}

# Waits until fewer than the allowed number of runs are in flight
throttle() {
  while [ "$(jobs -r -p | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# -----------------------------------------------------------------------------
# Control runs
# -----------------------------------------------------------------------------
# Every named test must pass on an unchanged copy, or no kill means anything
control_run() {
  local name="$1" copy="$work/control-$1"
  fresh_copy "$copy"
  if timeout "$limit" make -s -C "$copy" PT_ROOT="$copy" "$name" > "$copy/run.log" 2>&1; then
    echo pass > "$work/control-$name.result"
    rm -rf "$copy"
  else
    echo fail > "$work/control-$name.result"
  fi
}

for name in "$@"; do
  rm -f "$work/control-$name.result"
  throttle
  control_run "$name" &
done
wait

for name in "$@"; do
  if [ "$(cat "$work/control-$name.result" 2> /dev/null)" != pass ]; then
    echo "control run of $name fails on the unchanged design (log in $work/control-$name)"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Mutant runs
# -----------------------------------------------------------------------------
# Writes one word to ID.result: killed, survived, gone, broken or timeout
mutant_run() {
  local id="$1" file="$2" line="$3" test="$4" old="$5" new="$6"
  local copy="$work/$id" result="$work/$id.result" current matches status
  fresh_copy "$copy"

  # A line that moved is found again by its text, if that text is unique
  current="$(sed -n "${line}p" "$copy/$file")"
  if [ "$current" != "$old" ]; then
    matches="$(grep -n -F -x -- "$old" "$copy/$file" | cut -d: -f1)"
    if [ "$(printf '%s\n' "$matches" | grep -c .)" != 1 ]; then
      echo gone > "$result"
      return
    fi
    line="$matches"
  fi
  MUTANT_NEW="$new" MUTANT_LINE="$line" \
    perl -i -pe 'if ($. == $ENV{MUTANT_LINE}) { $_ = "$ENV{MUTANT_NEW}\n" }' "$copy/$file"
  echo "$line" > "$work/$id.line"

  timeout "$limit" make -s -C "$copy" PT_ROOT="$copy" "build-$test" > "$copy/build.log" 2>&1
  status=$?
  if [ "$status" = 124 ]; then
    echo timeout > "$result"
    return
  elif [ "$status" != 0 ]; then
    echo broken > "$result"
    return
  fi

  timeout "$limit" make -s -C "$copy" PT_ROOT="$copy" "$test" > "$copy/run.log" 2>&1
  status=$?
  if [ "$status" = 124 ]; then
    echo timeout > "$result"
  elif [ "$status" = 0 ]; then
    echo survived > "$result"
  else
    echo killed > "$result"
    rm -rf "$copy"
  fi
}

wanted() {
  local name
  for name in "${@:2}"; do
    [ "$name" = "$1" ] && return 0
  done
  return 1
}

while IFS=$'\t' read -r id kind file line test old new; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  wanted "$test" "$@" || continue
  rm -f "$work/$id.result" "$work/$id.line"
  throttle
  mutant_run "$id" "$file" "$line" "$test" "$old" "$new" &
done < "$table"
wait

# -----------------------------------------------------------------------------
# Results, in table order
# -----------------------------------------------------------------------------
killed=0
survived=0
waived=0
broken=0

while IFS=$'\t' read -r id kind file line test old new; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  wanted "$test" "$@" || continue
  [ -f "$work/$id.line" ] && line="$(cat "$work/$id.line")"
  where="$kind, $file:$line"
  case "$(cat "$work/$id.result" 2> /dev/null)" in
    killed)
      echo "mutant $id ($where): killed by $test"
      killed=$((killed + 1)) ;;
    survived)
      if cut -f1 "$waivers" | grep -q -x "$id"; then
        echo "mutant $id ($where): survived $test, waived"
        waived=$((waived + 1))
      else
        echo "mutant $id ($where): SURVIVED $test"
        survived=$((survived + 1))
      fi ;;
    gone)
      echo "mutant $id: line $file:$line is gone"
      broken=$((broken + 1)) ;;
    broken)
      echo "mutant $id ($where): does not build"
      broken=$((broken + 1)) ;;
    timeout)
      echo "mutant $id ($where): no result within ${limit} s of $test"
      broken=$((broken + 1)) ;;
    *)
      echo "mutant $id ($where): no result"
      broken=$((broken + 1)) ;;
  esac
done < "$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken or timed out"

# Every waiver is a proved equivalence. More than two is a miss of the
# requirements' figure, reported here and listed in the README's known issues.
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waived, over the limit of 2"
fi
[ "$survived" = 0 ] && [ "$broken" = 0 ] && [ "$killed" -gt 0 ]

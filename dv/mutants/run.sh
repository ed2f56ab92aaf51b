#!/usr/bin/env bash
# =============================================================================
# run.sh : applies each mutant to a copy and runs its test
# =============================================================================
# Usage: run.sh TEST...
# Runs every row of mutants.tsv whose test is named. A mutant is killed when
# its test fails, the cycle watchdog included. A copy that does not build is
# reported and fails the run, since its row must leave the table.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="$here/mutants.tsv"
waivers="$here/waivers.tsv"
work="$root/build/mutants"
mkdir -p "$work"

killed=0
survived=0
waived=0
broken=0

# Every named test must pass on an unchanged copy, or no kill means anything
control="$work/control"
rm -rf "$control"
mkdir -p "$control"
cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" "$control/"
for name in "$@"; do
  if ! make -s -C "$control" PT_ROOT="$control" "$name" > "$control/$name.log" 2>&1; then
    echo "control run of $name fails on the unchanged design"
    exit 1
  fi
done
rm -rf "$control"

while IFS=$'\t' read -r id kind file line test old new; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  wanted=0
  for name in "$@"; do
    [ "$name" = "$test" ] && wanted=1
  done
  [ "$wanted" = 1 ] || continue

  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" "$copy/"

  # A line that moved is found again by its text, if that text is unique
  current="$(sed -n "${line}p" "$copy/$file")"
  if [ "$current" != "$old" ]; then
    matches="$(grep -n -F -x -- "$old" "$copy/$file" | cut -d: -f1)"
    if [ "$(printf '%s\n' "$matches" | grep -c .)" != 1 ]; then
      echo "mutant $id: line $file:$line is gone"
      broken=$((broken + 1))
      continue
    fi
    line="$matches"
  fi
  MUTANT_OLD="$old" MUTANT_NEW="$new" MUTANT_LINE="$line" \
    perl -i -pe 'if ($. == $ENV{MUTANT_LINE}) { $_ = "$ENV{MUTANT_NEW}\n" }' "$copy/$file"

  if ! make -s -C "$copy" PT_ROOT="$copy" "build-$test" > "$copy/build.log" 2>&1; then
    echo "mutant $id ($kind, $file:$line): does not build"
    broken=$((broken + 1))
    continue
  fi
  if make -s -C "$copy" PT_ROOT="$copy" "$test" > "$copy/run.log" 2>&1; then
    if cut -f1 "$waivers" | grep -q -x "$id"; then
      echo "mutant $id ($kind, $file:$line): survived $test, waived"
      waived=$((waived + 1))
    else
      echo "mutant $id ($kind, $file:$line): SURVIVED $test"
      survived=$((survived + 1))
    fi
  else
    echo "mutant $id ($kind, $file:$line): killed by $test"
    killed=$((killed + 1))
  fi
  rm -rf "$copy"
done < "$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken"
[ "$survived" = 0 ] && [ "$broken" = 0 ] && [ "$waived" -le 2 ] && [ "$killed" -gt 0 ]

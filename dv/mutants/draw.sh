#!/usr/bin/env bash
# =============================================================================
# draw.sh : draws mutant lines and faults for one unit
# =============================================================================
# Usage: draw.sh UNIT TEST COUNT SEED
# Appends COUNT rows to mutants.tsv for the RTL files of UNIT. About half of
# the rows are drawn from control lines (valid, ready, state, hold, enables)
# and the rest from other logic. Rows already in the table are never redrawn.
set -euo pipefail

unit="$1"
test="$2"
count="$3"
seed="$4"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="$here/mutants.tsv"

# Fault operators, in order of preference for a line
operators=(
  '==|!='
  '!=|=='
  '&&|||'
  '|||&&'
  "1'b1|1'b0"
  "1'b0|1'b1"
  '<=|<'
  '>=|>'
  ' + 1| - 1'
  '!(|('
  '~|'
)

if [ ! -f "$table" ]; then
  {
    printf '# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n'
    printf '# design and run against its test. Drawn by draw.sh, never edited by hand.\n'
    printf 'id\tkind\tfile\tline\ttest\told\tnew\n'
  } > "$table"
fi

candidates="$(mktemp)"
trap 'rm -f "$candidates"' EXIT

# Logic lines: inside module bodies, not comments, assertions or declarations
case "$unit" in
  sd_init|sd_dist|sd_agent) files="$(ls "$root"/rtl/sd/pt_"$unit"*.sv)" ;;
  *)                        files="$(ls "$root"/rtl/"$unit"/*.sv)" ;;
esac
for file in $files; do
  grep -n -E "(==|!=|&&|\|\||1'b[01]|<=|>=|\+ 1|!\(|~)" "$file" \
    | grep -v -E '^[0-9]+:\s*(//|`PT_|input|output|logic|localparam|parameter|typedef)' \
    | grep -v -E 'for \(|\$clog2|assert|cover' \
    | sed "s|^|${file#"$root"/}:|" >> "$candidates" || true
done

control="$(grep -E 'valid|ready|state|hold|busy|done|stall|grant|_en|flush|stale' "$candidates" || true)"
data="$(grep -v -E 'valid|ready|state|hold|busy|done|stall|grant|_en|flush|stale' "$candidates" || true)"

half=$(( (count + 1) / 2 ))
pick() {
  printf '%s\n' "$1" | grep -v '^$' \
    | shuf -n "$2" --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed$3" -nosalt < /dev/zero 2> /dev/null)
}

{
  pick "$control" "$half" control | sed 's/^/control\t/'
  pick "$data" $(( count - half )) data | sed 's/^/data\t/'
} | while IFS=$'\t' read -r kind location; do
  file="${location%%:*}"
  rest="${location#*:}"
  line="${rest%%:*}"
  text="${rest#*:}"
  for operator in "${operators[@]}"; do
    old="${operator%%|*}"
    new="${operator#*|}"
    if [[ "$text" == *"$old"* ]]; then
      mutated="${text/"$old"/"$new"}"
      id="$(( $(grep -c -v '^#' "$table") ))"
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$id" "$kind" "$file" "$line" "$test" "$text" "$mutated" >> "$table"
      break
    fi
  done
done

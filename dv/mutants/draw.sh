#!/usr/bin/env bash
# =============================================================================
# draw.sh : draws mutant lines and faults for one unit
# =============================================================================
# Usage: draw.sh UNIT TEST COUNT SEED [CONTROL]
# UNIT is a folder under rtl/ or a file pattern under the root (rtl/sd/pt_sd_dist_cpl.sv),
# optionally with a line range (rtl/l1tlb/pt_l1tlb_miss.sv:120-160) that limits the draw
# to the lines of a change.
# Appends COUNT rows to mutants.tsv for the RTL files of UNIT: CONTROL of them
# (half by default) from control lines (valid, ready, state, hold, enables,
# counters) and the rest from other logic. Candidates are logic lines only: no comments,
# declarations, port connections, assertions or constant reset values.
set -euo pipefail

unit="$1"
test="$2"
count="$3"
seed="$4"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="$here/mutants.tsv"

# Fault operators in order of preference: pattern@replacement
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' \|\| @ \&\& '
  ' < @ <= '
  ' > @ >= '
  ' >= @ > '
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' \+ @ - '
  ' - @ + '
  ' & @ | '
  ' \| @ \& '
  '!\(@('
  '~@'
)

if [ ! -f "$table" ]; then
  {
    printf '# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n'
    printf '# design and run against its test. Drawn by draw.sh, never edited by hand.\n'
    printf 'id\tkind\tfile\tline\ttest\told\tnew\n'
  } > "$table"
fi

first=1
last=1000000
if [[ "$unit" == *.sv:* ]]; then
  range="${unit##*:}"
  unit="${unit%:*}"
  first="${range%-*}"
  last="${range#*-}"
fi

case "$unit" in
  sd_init|sd_dist|sd_agent) files="$(ls "$root"/rtl/sd/pt_"$unit"*.sv)" ;;
  *.sv)                     files="$(ls "$root"/$unit)" ;;
  *)                        files="$(ls "$root"/rtl/"$unit"/*.sv)" ;;
esac

candidates="$(mktemp)"
trap 'rm -f "$candidates"' EXIT

# Logic lines with at least one operator of the list
for file in $files; do
  awk -v name="${file#"$root"/}" -v first="$first" -v last="$last" '
    /`PT_/                                   { macro = 1 }
    macro                                    { if ($0 ~ /\)[[:space:]]*$/) macro = 0; next }
    NR < first || NR > last                  { next }
    /^[[:space:]]*\/\//                      { next }
    /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|function|for)/ { next }
    /^[[:space:]]*\./                        { next }
    /<=[[:space:]]*(\x27[01]|[0-9]+\x27[bdh][0-9a-fA-F]+|\x27\{)[^ ]*;[[:space:]]*$/ { next }
    /assert|cover|\$clog2|\$error|\$display/ { next }
    / == | != | && | \|\| | < | > | >= |1\x27b[01]| \+ | - | & | \| |!\(|~/ {
      printf "%s:%d:%s\n", name, NR, $0
    }
  ' "$file" >> "$candidates"
done

# Lines that already hold a mutant are not drawn again
taken="$(mktemp)"
trap 'rm -f "$candidates" "$taken"' EXIT
grep -v -E '^(#|id)' "$table" | awk -F'\t' '{ printf "%s:%s:%s\n", $3, $4, $6 }' > "$taken"
grep -v -F -x -f "$taken" "$candidates" > "$candidates.new" || true
mv "$candidates.new" "$candidates"

pattern='valid|ready|state|hold|busy|done|stall|grant|_en|flush|stale|count|take|push|pop|fire|load'
# Matched on the line's text only, not its file name (pt_counters)
control="$(grep -E "^[^:]*:[0-9]+:.*($pattern)" "$candidates" || true)"
data="$(grep -v -E "^[^:]*:[0-9]+:.*($pattern)" "$candidates" || true)"

half="${5:-$(( (count + 1) / 2 ))}"
pick() {
  printf '%s\n' "$1" | sed '/^$/d' \
    | shuf -n "$2" --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed$3" -nosalt < /dev/zero 2> /dev/null)
}

{
  pick "$control" "$half" "$unit-control" | sed 's/^/control\t/'
  pick "$data" $(( count - half )) "$unit-data" | sed 's/^/data\t/'
} | while IFS=$'\t' read -r kind location; do
  file="${location%%:*}"
  rest="${location#*:}"
  line="${rest%%:*}"
  text="${rest#*:}"
  for operator in "${operators[@]}"; do
    old="${operator%%@*}"
    new="${operator#*@}"
    mutated="$(printf '%s' "$text" | perl -pe "s@$old@$new@")"
    if [ "$mutated" != "$text" ]; then
      id="$(( $(grep -v -E '^(#|id)' "$table" | cut -f1 | sort -n | tail -1) + 1 ))"
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$id" "$kind" "$file" "$line" "$test" "$text" "$mutated" >> "$table"
      break
    fi
  done
done

#!/usr/bin/env bash
# =============================================================================
# equiv.sh : proves one mutant equivalent to the design
# =============================================================================
# Usage: equiv.sh ID TOP
# Applies mutant ID to a copy and proves the copy's TOP equal to the design's
# TOP with Yosys's equivalence passes (the SAT engine that eqy runs on each
# partition), with the matched state of both as the induction hypothesis.
# Exits 0 only when every equivalence is proven.
set -euo pipefail

id="$1"
top="$2"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="$here/mutants.tsv"
work="$root/build/mutants/equiv-$id"

row="$(awk -F'\t' -v id="$id" '$1 == id' "$table")"
[ -n "$row" ] || { echo "mutant $id: no such row"; exit 1; }
file="$(printf '%s\n' "$row" | cut -f3)"
old="$(printf '%s\n' "$row" | cut -f6)"
new="$(printf '%s\n' "$row" | cut -f7)"

rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/"

# The line is found by its text, which must be unique
line="$(grep -n -F -x -- "$old" "$work/$file" | cut -d: -f1)"
[ "$(printf '%s\n' "$line" | grep -c .)" = 1 ] || { echo "mutant $id: line $file is gone"; exit 1; }
MUTANT_NEW="$new" MUTANT_LINE="$line" \
  perl -i -pe 'if ($. == $ENV{MUTANT_LINE}) { $_ = "$ENV{MUTANT_NEW}\n" }' "$work/$file"

# The signal that the line assigns is left out of the matching, so that the
# logic it feeds is compared on each design's own value
lhs="$(printf '%s\n' "$old" | perl -ne 'print $1 if /^\s*(?:assign\s+)?([A-Za-z_]\w*)\s*<?=[^=]/')"
hide=""
[ -n "$lhs" ] && hide="rename -hide w:$lhs w:*.$lhs"

sources() {
  sed -e "s|\${PT_ROOT}|$1|g" -e 's|^+incdir+|-I |' "$root/rtl/pt_hyp.f" | tr '\n' ' '
}

cat > "$work/equiv.ys" << EOF
read_slang -DFORMAL -DPT_NO_ASSERT $(sources "$root") --top $top
hierarchy -top $top
proc; flatten; memory; opt_clean
$hide
rename $top gold
design -stash gold
read_slang -DFORMAL -DPT_NO_ASSERT $(sources "$work") --top $top
hierarchy -top $top
proc; flatten; memory; opt_clean
$hide
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOF

if yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null 2>&1; then
  grep -E 'cells are proven|successfully proven' "$work/equiv.log"
  echo "mutant $id: equivalent in $top"
else
  grep -E 'are proven|Unproven' "$work/equiv.log" | head -5 || true
  echo "mutant $id: not proven equivalent in $top"
  exit 1
fi

#!/usr/bin/env bash
# =============================================================================
# run.sh : reference model against Spike on single and two-stage tables
# =============================================================================
# Usage: run.sh [CONFIGS]
# Each line of CONFIGS (seed, mode, adue) gives one probe program. Every probe
# counts once, and a program that does not build or run counts as one failure.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
configs="${1:-$root/dv/tests/cases/spike/configs.txt}"
work="$root/build/spike"
spike="${SPIKE:-spike}"
cross="${RISCV_GCC:-riscv64-unknown-elf-gcc}"
mkdir -p "$work"

passed=0
failed=0
names=()

finish() {
  echo "$passed passed, $failed failed"
  [ "$failed" = 0 ]
  exit $?
}

# =============================================================================
# Tools
# =============================================================================
for tool in "$spike" "$cross" dtc g++; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    failed=$((failed + 1))
  fi
done
[ "$failed" = 0 ] || finish

# Program and tables at 0x80000000, leaf targets from 4 GiB to 8 GiB
memory="-m0x80000000:0x10000000,0x100000000:0x100000000"
cflags="-march=rv64gch -mabi=lp64d -mcmodel=medany -nostdlib -ffreestanding -O1 -Wall"

gen="$work/spike_gen"
if ! g++ -std=c++17 -O2 -Wall -Wextra -I"$root/dv/model" -o "$gen" "$here/spike_gen.cpp" \
    "$root/dv/model/sparse_mem.cpp" "$root/dv/model/pt_builder.cpp" \
    "$root/dv/model/pt_model.cpp" "$root/dv/model/pt_scoreboard.cpp" >"$work/gen_build.log" 2>&1; then
  cat "$work/gen_build.log"
  failed=$((failed + 1))
  finish
fi

# =============================================================================
# One program
# =============================================================================
# Prints the check's summary line last. ADUE=1 programs run with Svadu, and
# the others without, where a clear A or D bit faults. Two-stage programs
# (a mode of the form VS-G) run with the hypervisor extension.
run_program() {
  local name="$1" seed="$2" mode="$3" adue="$4" corrupt="$5"
  local dir="$work/$name"
  local isa="rv64gc"
  [[ "$mode" == *-* ]] && isa="rv64gch"
  [ "$adue" = 1 ] && isa="${isa}_svadu"
  rm -rf "$dir"
  mkdir -p "$dir"

  "$gen" gen --seed "$seed" --mode "$mode" --adue "$adue" --corrupt "$corrupt" --out "$dir" >"$dir/gen.log" 2>&1 ||
    { echo "$name: generator failed"; return 1; }
  # shellcheck disable=SC2086
  "$cross" $cflags -Wl,--no-warn-rwx-segments -T "$here/link.ld" -o "$dir/probe.elf" \
    "$here/start.S" "$here/probe_main.c" "$dir/probes.S" >"$dir/build.log" 2>&1 ||
    { echo "$name: program build failed, see $dir/build.log"; return 1; }
  # shellcheck disable=SC2086
  timeout 60 "$spike" --isa="$isa" $memory +signature="$dir/signature.txt" +signature-granularity=8 \
    "$dir/probe.elf" >"$dir/spike.log" 2>&1
  local status=$?
  if [ "$status" != 0 ]; then
    echo "$name: simulator exit $status, see $dir/spike.log"
    return 1
  fi
  "$gen" check "$dir/expected.txt" "$dir/signature.txt" >"$dir/check.log" 2>&1
  sed "s/^probe /$name probe /" "$dir/check.log"
}

# Adds the counts of a summary line, or one failure when there is none
count() {
  local summary
  summary="$(tail -1 <<<"$1")"
  if [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    failed=$((failed + 1))
  fi
}

# =============================================================================
# Programs
# =============================================================================
if [ ! -r "$configs" ]; then
  echo "cannot read $configs"
  failed=$((failed + 1))
  finish
fi

while read -r seed mode adue rest; do
  [[ "$seed" =~ ^[0-9]+$ ]] || continue
  if [ -n "$rest" ] || [[ ! "$mode" =~ ^(sv(39|48|57)|(bare|sv39|sv48|sv57)-(bare|sv39x4|sv48x4|sv57x4))$ ]] ||
    [ "$mode" = bare-bare ] || [[ ! "$adue" =~ ^[01]$ ]]; then
    echo "unparsed config line: $seed $mode $adue $rest"
    failed=$((failed + 1))
    continue
  fi
  name="${mode/-/_}_seed${seed}_adue${adue}"
  names+=("$name")
  output="$(run_program "$name" "$seed" "$mode" "$adue" 0)"
  grep -v "passed, .* failed$" <<<"$output"
  echo "$name: $(tail -1 <<<"$output")"
  count "$output"
done <"$configs"

# Probes by access and by the reason for the model's answer
echo "probes by reason:"
for name in "${names[@]}"; do
  cat "$work/$name/expected.txt" 2>/dev/null
done | grep -o ' \(fetch\|load\|store\) .*\] ' | awk '{ print $1, $NF }' | tr -d '[]' | sort | uniq -c |
  awk '{ printf "  %-6s %-20s %5d\n", $2, $3, $1 }'

# =============================================================================
# Control
# =============================================================================
# One leaf is made invalid behind the model's back, once in a single-stage
# and once in a two-stage program. The check must see it, otherwise the
# comparison has lost its teeth and the run fails.
for control in "sv39" "sv57-sv57x4"; do
  output="$(run_program "control_${control/-/_}_seed1" 1 "$control" 0 1)"
  summary="$(tail -1 <<<"$output")"
  if [[ "$summary" =~ ^[0-9]+\ passed,\ ([1-9][0-9]*)\ failed$ ]]; then
    echo "control $control: corrupted leaf reported ($summary)"
    passed=$((passed + 1))
  else
    echo "control $control: corrupted leaf not reported ($summary)"
    failed=$((failed + 1))
  fi
done

finish

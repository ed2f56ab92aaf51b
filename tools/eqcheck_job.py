#!/usr/bin/env python3
# =============================================================================
# eqcheck_job.py : job file of one equivalence run
# =============================================================================

import argparse
import sys

# Findings of the reference that leave values open in the RTL
OPEN_KINDS = ("x", "undriven", "full_case", "parallel_case")


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def open_findings(path):
    found = []
    with open(path) as findings:
        for line in findings:
            words = line.split()
            if words and words[0] == "stop":
                sys.exit(f"{path}: the reference was not written: {line.strip()}")
            if words and words[0] in OPEN_KINDS:
                found.append(line.strip())
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--stages")
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--ignore", action="append", default=[])
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--budget", type=int, required=True)
    parser.add_argument("--memory", type=int, required=True)
    args = parser.parse_args()

    # The RTL's open values let any netlist value pass there
    golden_x = "dont_care" if open_findings(args.findings) else "free"

    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        f"  - ['in/{args.netlist}', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
    ]
    if args.stages:
        lines.append(f"hints: {quoted([args.stages])}")
    if args.ignore:
        lines.append(f"ignored_cells: {quoted(args.ignore)}")
    lines += [
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
        f"budget_rss_gb: {args.memory}",
    ]
    print("\n".join(lines))


if __name__ == "__main__":
    main()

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
    parser.add_argument("--golden", action="append", required=True)
    parser.add_argument("--candidate", action="append", required=True)
    parser.add_argument("--findings")
    parser.add_argument("--stages")
    parser.add_argument("--paired", action="store_true")
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--budget", type=int, required=True)
    parser.add_argument("--memory", type=int, required=True)
    args = parser.parse_args()

    lines = [
        "input_paths:",
        f"  - {quoted(args.golden)}",
        f"  - {quoted(args.candidate)}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        f"clock: {quoted(args.clock)}",
    ]

    # Netlist against netlist: the layout keeps every register and its name
    if args.paired:
        lines.append("registers: paired")
    else:
        lines += ["mode: replace", "coarse_cells: true"]

    # The RTL's open values let any netlist value pass there
    if args.findings:
        golden_x = "dont_care" if open_findings(args.findings) else "free"
        lines.append(f"golden_x: {golden_x}")

    if args.stages:
        lines.append(f"hints: {quoted([args.stages])}")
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

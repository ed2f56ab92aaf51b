#!/usr/bin/env python3
# =============================================================================
# eqcheck_job.py : job file of one equivalence run
# =============================================================================

import argparse


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--candidate-top")
    parser.add_argument("--golden", action="append", required=True)
    parser.add_argument("--candidate", action="append", required=True)
    parser.add_argument("--paired", action="store_true")
    parser.add_argument("--no-control-rule", action="store_true")
    parser.add_argument("--hints", action="append", default=[])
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
        f"verilog_design2_top: '{args.candidate_top or args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        f"clock: {quoted(args.clock)}",
    ]

    # Netlist against netlist: the layout keeps every register and its name
    if args.paired:
        lines.append("registers: paired")
    else:
        lines += ["mode: replace", "coarse_cells: true"]

        # The netlist has to agree whatever an unknown value of the RTL holds
        lines.append("golden_x: free")

    if args.no_control_rule:
        lines.append("control_rule: off")
    if args.hints:
        lines.append(f"hints: {quoted(args.hints)}")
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

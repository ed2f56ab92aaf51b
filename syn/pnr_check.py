#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : pass or fail of a layout run
# =============================================================================

import json
import re
import sys
from pathlib import Path

STAGES = [
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_report",
    "6_1_merge",
]
CORNERS = ["WC", "BC"]

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
SLACK_LINE = re.compile(
    rf"slack (\w+)\s+setup_worst\s+{NUMBER}\s+setup_total\s+{NUMBER}"
    rf"\s+hold_worst\s+{NUMBER}\s+hold_total\s+{NUMBER}$")
NETS_LINE = re.compile(r"nets signal ([0-9]+) unrouted ([0-9]+)$")
CELLS_LINE = re.compile(rf"cells ([0-9]+) macros ([0-9]+) area {NUMBER}$")
DIE_LINE = re.compile(rf"die {NUMBER} x {NUMBER} core_area {NUMBER} utilization {NUMBER}$")
TIME_LINE = re.compile(r"Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\..*"
                       r"Peak memory: ([0-9]+)KB\.")
FINISH_LINES = {
    "setup_count": re.compile(r"setup violation count ([0-9]+)$"),
    "hold_count": re.compile(r"hold violation count ([0-9]+)$"),
    "setup_worst": re.compile(rf"worst slack max {NUMBER}$"),
    "setup_total": re.compile(rf"tns max {NUMBER}$"),
}
# Cells at each stage from the flow's metrics (standard cells and macros, fill
# cells aside), the synthesized netlist's from the floorplan hook
STAGE_CELLS = [
    ("netlist", "2_1_floorplan", "synth"),
    ("floorplan", "2_1_floorplan", "floorplan"),
    ("global place", "3_3_place_gp", "globalplace"),
    ("resize", "3_4_place_resized", "placeopt"),
    ("detailed place", "3_5_place_dp", "detailedplace"),
    ("clock tree", "4_1_cts", "cts"),
    ("global route", "5_1_grt", "globalroute"),
    ("routed", "6_report", "finish"),
]
# Hold buffers of each repair step, the last from the routed repair hook
HOLD_BUFFERS = [
    ("clock tree", "4_1_cts", "cts__design__instance__count__hold_buffer"),
    ("global route", "5_1_grt", "globalroute__design__instance__count__hold_buffer"),
    ("detailed route", "5_2_route", "detailedroute__timing__repair__hold_buffer"),
]
ROUTED_ROUNDS = ("5_2_route", "detailedroute__timing__repair__rounds")

DRC_ENTRY = re.compile(r"\s*violation type: .+")
DRC_DETAIL = re.compile(r"\s*(srcs:|congestion information:|bbox = |comment:).*")

failures = []


def fail(message):
    failures.append(message)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return None
    return path.read_text().splitlines()


# -----------------------------------------------------------------------------
# Stage times and memory
# -----------------------------------------------------------------------------
def stage_times(log_dir):
    rows = []
    for stage in STAGES:
        lines = read(log_dir / f"{stage}.log")
        if lines is None:
            continue
        found = None
        for line in lines:
            match = TIME_LINE.search(line)
            if match:
                hours, minutes, seconds, memory = match.groups()
                found = (int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds),
                         int(memory) / 1024 / 1024)
        if found is None:
            fail(f"no time line in stage {stage}")
            continue
        rows.append((stage, *found))
    return rows


# -----------------------------------------------------------------------------
# Cell counts and hold buffers from the metrics of each stage
# -----------------------------------------------------------------------------
# A stage may write a metric more than once, so every value is kept
def all_values(pairs):
    metrics = {}
    for key, value in pairs:
        metrics.setdefault(key, []).append(value)
    return metrics


def stage_metrics(log_dir, stage, cache):
    if stage not in cache:
        path = log_dir / f"{stage}.json"
        cache[stage] = None
        if not path.is_file():
            fail(f"missing metrics {path}")
        else:
            try:
                cache[stage] = json.loads(path.read_text(), object_pairs_hook=all_values)
            except ValueError as error:
                fail(f"unreadable metrics {path.name}: {error}")
    return cache[stage]


def metric_count(log_dir, stage, key, cache):
    metrics = stage_metrics(log_dir, stage, cache)
    if metrics is None:
        return None
    values = metrics.get(key, [])
    if not values:
        fail(f"missing metric {key} in {stage}.json")
        return None
    if any(not isinstance(value, int) or isinstance(value, bool) or value < 0 for value in values):
        fail(f"malformed metric {key} in {stage}.json: {values}")
        return None
    if len(set(values)) > 1:
        fail(f"metric {key} in {stage}.json has differing values {values}")
        return None
    return values[0]


def stage_cells(log_dir):
    cache = {}
    rows = []
    for label, stage, prefix in STAGE_CELLS:
        if prefix == "synth":
            cells = metric_count(log_dir, stage, "synth__design__instance__count", cache)
        else:
            counts = [metric_count(log_dir, stage, f"{prefix}__design__instance__count__{kind}", cache)
                      for kind in ("stdcell", "macros")]
            cells = None if None in counts else sum(counts)
        rows.append((label, cells))
    buffers = [(label, metric_count(log_dir, stage, key, cache)) for label, stage, key in HOLD_BUFFERS]
    rounds = metric_count(log_dir, *ROUTED_ROUNDS, cache)
    return rows, buffers, rounds


# -----------------------------------------------------------------------------
# Summary written by the final report hook
# -----------------------------------------------------------------------------
def summary(report):
    figures = {}
    lines = read(report)
    if lines is None:
        return figures
    for line in lines:
        line = line.strip()
        if not line:
            continue
        if match := SLACK_LINE.match(line):
            corner = match.group(1)
            values = [float(value) for value in match.groups()[1:]]
            figures[corner] = dict(zip(["setup_worst", "setup_total", "hold_worst", "hold_total"],
                                       values))
        elif match := NETS_LINE.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := CELLS_LINE.match(line):
            figures["cells"] = int(match.group(1))
            figures["macros"] = int(match.group(2))
            figures["area"] = float(match.group(3))
        elif match := DIE_LINE.match(line):
            figures["die"] = (float(match.group(1)), float(match.group(2)))
            figures["core_area"] = float(match.group(3))
            figures["utilization"] = float(match.group(4))
        else:
            fail(f"unparsed line in {report.name}: {line}")
    for key in CORNERS + ["nets", "cells", "die"]:
        if key not in figures:
            fail(f"missing section {key} in {report.name}")
    return figures


# -----------------------------------------------------------------------------
# Violation counts and worst slack of the flow's own final report, taken over
# both corners, which must agree with the summary
# -----------------------------------------------------------------------------
def finish(report):
    figures = {}
    lines = read(report)
    if lines is None:
        return figures
    for line in lines:
        line = line.strip()
        for key, pattern in FINISH_LINES.items():
            if match := pattern.match(line):
                if key in figures:
                    fail(f"{key} given twice in {report.name}")
                figures[key] = float(match.group(1))
    for key in FINISH_LINES:
        if key not in figures:
            fail(f"missing section {key} in {report.name}")
    return figures


# -----------------------------------------------------------------------------
# Violations left by the router
# -----------------------------------------------------------------------------
def drc_count(report):
    count = 0
    lines = read(report)
    if lines is None:
        return None
    for line in lines:
        if not line.strip():
            continue
        if DRC_ENTRY.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            fail(f"unparsed line in {report.name}: {line.strip()}")
    return count


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py WORK_DIR DESIGN")
    work = Path(sys.argv[1])
    design = sys.argv[2]
    log_dir = work / "logs" / "asap7" / design / "base"
    report_dir = work / "reports" / "asap7" / design / "base"

    times = stage_times(log_dir)
    figures = summary(report_dir / "6_summary.rpt")
    flow = finish(report_dir / "6_finish.rpt")
    violations = drc_count(report_dir / "5_route_drc.rpt")
    cells, buffers, rounds = stage_cells(log_dir)

    print(f"{'stage':<24}{'seconds':>10}{'peak GB':>10}")
    for stage, seconds, memory in times:
        print(f"{stage:<24}{seconds:>10.0f}{memory:>10.2f}")
    print(f"{'total':<24}{sum(row[1] for row in times):>10.0f}"
          f"{max((row[2] for row in times), default=0):>10.2f}")
    print()

    print(f"{'corner':<8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>12}{'hold TNS':>14}  (ps)")
    for corner in CORNERS:
        if corner not in figures:
            continue
        slack = figures[corner]
        print(f"{corner:<8}{slack['setup_worst']:>12.2f}{slack['setup_total']:>14.2f}"
              f"{slack['hold_worst']:>12.2f}{slack['hold_total']:>14.2f}")
        for name, value in slack.items():
            if value < 0:
                fail(f"{corner} {name} is {value:.2f} ps")
    for kind in ("setup", "hold"):
        if f"{kind}_count" in flow:
            count = flow[f"{kind}_count"]
            print(f"endpoints failing {kind} at either corner: {count:.0f}")
            if count > 0:
                fail(f"{count:.0f} endpoints fail {kind} in the final report")
    if "setup_worst" in flow and flow["setup_worst"] < 0:
        fail(f"final report setup worst slack is {flow['setup_worst']:.2f} ps")
    if "setup_worst" in flow and all(corner in figures for corner in CORNERS):
        worst = min(figures[corner]["setup_worst"] for corner in CORNERS)
        if abs(worst - flow["setup_worst"]) > 0.01:
            fail(f"summary setup worst slack {worst:.2f} ps differs from the final "
                 f"report's {flow['setup_worst']:.2f} ps")
    print()

    if "nets" in figures:
        print(f"signal nets {figures['nets']}, unrouted {figures['unrouted']}")
        if figures["unrouted"] > 0:
            fail(f"{figures['unrouted']} nets unrouted")
    if violations is not None:
        print(f"router DRC violations {violations}")
    if violations:
        fail(f"{violations} DRC violations")
    print()

    print(f"{'stage':<24}{'cells':>12}")
    for label, count in cells:
        print(f"{label:<24}{'missing' if count is None else f'{count:,}':>12}")
    print()
    print(f"{'hold repair':<24}{'buffers':>12}")
    for label, count in buffers:
        print(f"{label:<24}{'missing' if count is None else f'{count:,}':>12}")
    print(f"rounds of the routed repair: {'missing' if rounds is None else rounds}")
    print()

    if "cells" in figures:
        print(f"cells {figures['cells']} ({figures['macros']} macros), area {figures['area']:.0f} um2")
    if "die" in figures:
        width, height = figures["die"]
        print(f"die {width:.1f} x {height:.1f} um, utilization {figures['utilization']:.1f} %")
    print()

    for message in failures:
        print(f"FAIL {message}")
    print("pnr: " + ("fail" if failures else "pass"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# summary.py : per-file line and branch figures from merged coverage
# =============================================================================
# Usage: summary.py MERGED.info MERGED.dat EXCLUSIONS REPORT
# Reads the lcov file written by verilator_coverage --write-info, drops the
# excluded lines, and writes line and branch percentages for every file under
# rtl/, then the user cover points of the merged data file. Exits 1 when a
# figure is under the target or a cover point was never hit.

import collections
import os
import sys

TARGET = 90.0

info_path, dat_path, exclusions_path, report_path = sys.argv[1:5]
root = os.environ["PT_ROOT"]

# Exclusions, one "file line reason" a line
excluded = set()
for number, text in enumerate(open(exclusions_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 2)
    if len(fields) < 3 or not fields[1].isdigit():
        sys.exit(f"coverage: {exclusions_path}:{number}: expected file, line and reason")
    excluded.add((fields[0], int(fields[1])))

# Line and branch records of the rtl/ files
lines = collections.defaultdict(dict)
branches = collections.defaultdict(dict)
source = None
for text in open(info_path):
    text = text.strip()
    if text.startswith("SF:"):
        path = os.path.relpath(os.path.realpath(text[3:]), root)
        source = path if path.startswith("rtl/") else None
    elif source and text.startswith("DA:"):
        line, count = text[3:].split(",")[:2]
        if (source, int(line)) not in excluded:
            lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
    elif source and text.startswith("BRDA:"):
        line, block, branch, count = text[5:].split(",")
        if (source, int(line)) not in excluded:
            key = (int(line), block, branch)
            branches[source][key] = branches[source].get(key, 0) + int(count)

if not lines:
    sys.exit("coverage: no rtl/ records in " + info_path)


def figure(points):
    hit = sum(1 for count in points.values() if count > 0)
    return hit, len(points), 100.0 * hit / len(points) if points else 100.0


# User cover points
covers = collections.defaultdict(int)
for text in open(dat_path):
    if not text.startswith("C '"):
        continue
    key, count = text[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
    if fields.get("t") == "user":
        covers[(fields.get("f", "?"), fields.get("h", "?"))] += int(count)

# Report
rows = []
for source in sorted(lines):
    line_hit, line_total, line_pct = figure(lines[source])
    branch_hit, branch_total, branch_pct = figure(branches[source])
    rows.append((min(line_pct, branch_pct), source, line_hit, line_total, line_pct,
                 branch_hit, branch_total, branch_pct))

all_lines = {(source, line): count for source in lines for line, count in lines[source].items()}
all_branches = {(source, key): count for source in branches for key, count in branches[source].items()}
line_hit, line_total, line_pct = figure(all_lines)
branch_hit, branch_total, branch_pct = figure(all_branches)

report = [f"{'File':48} {'Lines':>16} {'Branches':>16}"]
for _, source, lh, lt, lp, bh, bt, bp in sorted(rows):
    report.append(f"{source:48} {lh:5}/{lt:5} {lp:5.1f}% {bh:5}/{bt:5} {bp:5.1f}%")
report.append(f"{'Total':48} {line_hit:5}/{line_total:5} {line_pct:5.1f}% "
              f"{branch_hit:5}/{branch_total:5} {branch_pct:5.1f}%")
report.append("")
report.append(f"{'Cover point':72} {'Hits':>8}")
for (source, name), count in sorted(covers.items()):
    report.append(f"{os.path.basename(source) + ' ' + name:72} {count:8}")
report.append(f"Excluded lines: {len(excluded)}")

failures = []
if line_pct < TARGET:
    failures.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
if branch_pct < TARGET:
    failures.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
if not covers:
    failures.append("no cover points in the data")
missed = [name for (_, name), count in covers.items() if count == 0]
if missed:
    failures.append(f"{len(missed)} of {len(covers)} cover points never hit")

report += ["coverage: FAIL, " + failure for failure in failures] or ["coverage: PASS"]
open(report_path, "w").write("\n".join(report) + "\n")
print(report[0])
print("\n".join(report[1:1 + min(5, len(rows))]))
print(report[len(rows) + 1])
print("\n".join(report[-max(len(failures), 1):]))
print("report: " + report_path)
sys.exit(1 if failures else 0)

#!/usr/bin/env python3
# =============================================================================
# summary.py : per-file coverage and cover points of one build
# =============================================================================
# Usage: summary.py BUILD MERGED.info MERGED.dat EXCLUSIONS POINTS DATA_DIR REPORT
# Exits 1 when a figure is under the target, a cover point that is not a
# known issue was never hit, or an input cannot be read.

import collections
import glob
import os
import sys

TARGET = 90.0
SHOWN_FILES = ("rtl/xc/", "rtl/l2tlb/pt_l2tlb_census.sv")

build, info_path, dat_path, exclusions_path, points_path, data_dir, report_path = sys.argv[1:8]
root = os.environ["PT_ROOT"]


def fail(message):
    sys.exit(f"coverage {build}: {message}")


# -----------------------------------------------------------------------------
# Exclusions, one "file line reason" a line
# -----------------------------------------------------------------------------
excluded = {}
for number, text in enumerate(open(exclusions_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 2)
    if len(fields) < 3 or not fields[1].isdigit():
        fail(f"{exclusions_path}:{number}: expected file, line and reason")
    excluded[(fields[0], int(fields[1]))] = fields[2]

# -----------------------------------------------------------------------------
# Points of the test plan, and cover points known to stay unhit
# -----------------------------------------------------------------------------
planned = {}
known = {}
for number, text in enumerate(open(points_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 3)
    if len(fields) < 3 or fields[1] not in ("plan", "rtl") or fields[2] not in ("hyp", "native", "both"):
        fail(f"{points_path}:{number}: expected point, plan or rtl, builds and an optional reason")
    name, source, builds = fields[:3]
    if builds not in (build, "both"):
        continue
    if source == "plan":
        planned[name] = 0
    if len(fields) == 4:
        known[name] = fields[3]

# -----------------------------------------------------------------------------
# Line and branch records of the rtl/ files
# -----------------------------------------------------------------------------
lines = collections.defaultdict(dict)
branches = collections.defaultdict(dict)
used_exclusions = set()
source = None
for text in open(info_path):
    text = text.strip()
    if text.startswith("SF:"):
        path = os.path.relpath(os.path.realpath(text[3:]), root)
        source = path if path.startswith("rtl/") else None
    elif source and text.startswith("DA:"):
        line, count = text[3:].split(",")[:2]
        if (source, int(line)) in excluded:
            used_exclusions.add((source, int(line)))
            continue
        lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
    elif source and text.startswith("BRDA:"):
        line, block, branch, count = text[5:].split(",")
        if (source, int(line)) in excluded:
            continue
        key = (int(line), block, branch)
        branches[source][key] = branches[source].get(key, 0) + (0 if count == "-" else int(count))

if not lines:
    fail("no rtl/ records in " + info_path)
stale = sorted(set(excluded) - used_exclusions)
if stale:
    fail("exclusion matches no measured line: " + ", ".join(f"{path}:{line}" for path, line in stale))


def figure(points):
    hit = sum(1 for count in points.values() if count > 0)
    return hit, len(points), 100.0 * hit / len(points) if points else 100.0


# -----------------------------------------------------------------------------
# RTL cover points, summed over the instances of a module
# -----------------------------------------------------------------------------
covers = collections.defaultdict(int)
for text in open(dat_path):
    if not text.startswith("C '"):
        continue
    key, count = text[3:].rstrip().rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
    if fields.get("t") != "user":
        continue
    module = os.path.basename(fields.get("f", "?"))
    name = fields.get("h", "?").split(".")[-1]
    covers[(module, name)] += int(count)
if not covers:
    fail("no RTL cover points in " + dat_path)

# -----------------------------------------------------------------------------
# Harness points of every run of this build
# -----------------------------------------------------------------------------
runs = glob.glob(os.path.join(data_dir, f"{build}-*.points"))
if not runs:
    fail(f"no harness point files {build}-*.points in {data_dir}")
unplanned = set()
for path in runs:
    for number, text in enumerate(open(path), 1):
        fields = text.split()
        if len(fields) != 2 or not fields[1].isdigit():
            fail(f"{path}:{number}: expected a point and a count")
        if fields[0] in planned:
            planned[fields[0]] += int(fields[1])
        else:
            unplanned.add(fields[0])
if unplanned:
    fail("points counted by the harness but not in the plan: " + ", ".join(sorted(unplanned)))

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
rows = []
for path in sorted(lines):
    line_hit, line_total, line_pct = figure(lines[path])
    branch_hit, branch_total, branch_pct = figure(branches[path])
    rows.append((min(line_pct, branch_pct), path, line_hit, line_total, line_pct, branch_hit, branch_total,
                 branch_pct))
all_lines = {(path, line): count for path in lines for line, count in lines[path].items()}
all_branches = {(path, key): count for path in branches for key, count in branches[path].items()}
line_hit, line_total, line_pct = figure(all_lines)
branch_hit, branch_total, branch_pct = figure(all_branches)


def row(path, lh, lt, lp, bh, bt, bp):
    return f"{path:44} {lh:5}/{lt:5} {lp:5.1f}% {bh:5}/{bt:5} {bp:5.1f}%"


header = f"{'File (' + build + ')':44} {'Lines':>18} {'Branches':>18}"
table = [row(path, *numbers) for _, path, *numbers in sorted(rows)]
total = row("Total", line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct)

point_rows = []
unhit = []
for (module, name), count in sorted(covers.items()):
    note = known.get(name, "")
    point_rows.append(f"{module + ' ' + name:56} {count:8}  {'known issue: ' + note if note and not count else ''}")
    if count == 0 and not note:
        unhit.append(name)
for name, count in sorted(planned.items()):
    note = known.get(name, "")
    point_rows.append(f"{'plan ' + name:56} {count:8}  {'known issue: ' + note if note and not count else ''}")
    if count == 0 and not note:
        unhit.append(name)

failures = []
if line_pct < TARGET:
    failures.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
if branch_pct < TARGET:
    failures.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
if unhit:
    failures.append(f"{len(unhit)} cover points never hit: {', '.join(unhit)}")

hits = sum(1 for count in covers.values() if count) + sum(1 for count in planned.values() if count)
verdict = [f"coverage {build}: FAIL, {failure}" for failure in failures] or [f"coverage {build}: PASS"]
summary = [f"cover points hit: {hits} of {len(covers) + len(planned)} ({len(covers)} RTL, {len(planned)} plan), "
           f"{len(known)} listed as known issues", f"excluded lines: {len(excluded)}"]
report = [header] + table + [total, ""] + [f"{'Cover point':56} {'Hits':>8}"] + point_rows + [""] + summary + verdict
open(report_path, "w").write("\n".join(report) + "\n")

# Console: the total, the five lowest files and the files named above
shown = sorted(rows)[:5] + [item for item in sorted(rows, key=lambda item: item[1])
                            if item[1].startswith(SHOWN_FILES) and item not in sorted(rows)[:5]]
print(header)
print("\n".join(row(path, *numbers) for _, path, *numbers in shown))
print(total)
print("\n".join(summary + verdict))
print("report: " + report_path)
sys.exit(1 if failures else 0)

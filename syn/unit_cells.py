#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : per-unit cells, registers and macros from a cell report
# =============================================================================
"""Summarize the cell report of a synthesis with the units kept apart.

The report has one section per built module ("=== name ==="), each with a
line of total cells and area and one line per cell type. A module built in
place more than once appears as variants (name$1, name$2 ..); their mean is
given. The two L1 TLBs are one module with different sizes: the larger is
the DTLB, as it has more entries.
"""

import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (.+) ===$")
TOTAL = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells$")
CELL = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$")

UNITS = [
    ("pt_sd_agent", "Shootdown agent, per hart"),
    ("pt_l2tlb", "L2 slice without its census, per hart"),
    ("pt_l2tlb_census", "L2 census, per hart"),
    ("pt_walker", "Walker with walk caches"),
    ("pt_axi", "AXI manager"),
    ("pt_sd_init", "Shootdown initiator"),
    ("pt_sd_dist", "Shootdown distributor"),
    ("pt_xc", "Inter-cluster unit"),
    ("pt_regs", "Registers without the counters"),
    ("pt_counters", "Event counters"),
    ("pt_top", "Top level (reset, error merge, glue)"),
]


def read_report(path):
    modules = {}
    name = None
    with open(path, encoding="ascii", errors="replace") as report:
        for line in report:
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                if name == "design hierarchy":
                    name = None
                    continue
                modules[name] = {"cells": 0, "area": 0.0, "registers": 0, "macros": 0, "macro_area": 0.0}
                continue
            if name is None:
                continue
            match = TOTAL.match(line)
            if match:
                modules[name]["cells"] = int(match.group(1))
                modules[name]["area"] = float(match.group(2))
                continue
            match = CELL.match(line)
            if match:
                count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
                if cell.startswith("DFF"):
                    modules[name]["registers"] += count
                elif cell.startswith("fakeram"):
                    modules[name]["macros"] += count
                    modules[name]["macro_area"] += area
    return modules


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: unit_cells.py CELL_REPORT BUILD HARTS")
    report, build, harts = sys.argv[1:]
    modules = read_report(report)
    if not modules:
        sys.exit("no module sections found")

    # Variants of one module, by the name before "$"
    groups = defaultdict(list)
    for name, figures in modules.items():
        groups[name.split("$")[0]].append(figures)

    def mean(rows):
        return {key: sum(row[key] for row in rows) / len(rows) for key in rows[0]}

    # The L1 TLB module, one group per size
    l1 = sorted((mean(rows) for base, rows in groups.items() if base.startswith("pt_l1tlb")),
                key=lambda row: row["cells"])
    if len(l1) != 2:
        sys.exit(f"expected the two L1 TLB modules, found {len(l1)}")
    table = [("L1 ITLB, per hart", l1[0]), ("L1 DTLB, per hart", l1[1])]
    for base, label in UNITS:
        if base not in groups:
            sys.exit(f"module {base} missing from the report")
        table.append((label, mean(groups[base])))

    print(f"Units of the {build.upper()} build at {harts} harts, each built apart")
    print()
    print("| Unit | Cells | Registers | Macros | Macro area (um2) | Cell area (um2) |")
    print("| --- | --- | --- | --- | --- | --- |")
    for label, row in table:
        print(f"| {label} | {row['cells']:,.0f} | {row['registers']:,.0f} | {row['macros']:.0f} "
              f"| {row['macro_area']:,.0f} | {row['area'] - row['macro_area']:,.0f} |")


if __name__ == "__main__":
    main()

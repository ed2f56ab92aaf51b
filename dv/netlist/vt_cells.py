#!/usr/bin/env python3
# =============================================================================
# vt_cells.py : models of other Vt cells from the RVT models
# =============================================================================
"""Write a model for every low-Vt or super-low-Vt cell that a netlist uses.

The kit has Verilog models of its RVT cells only, and a cell has the same
function at every Vt. Each model written here wraps the RVT cell of the same
name, so the netlist is simulated exactly as the layout wrote it.
"""

import argparse
import re
import sys

CELL = re.compile(r"\b(\w+)_ASAP7_75t_(L|SL)\b")
MODULE = re.compile(r"^\s*module\s+(\w+)\s*(\(([^)]*)\))?\s*;(.*?)^\s*endmodule", re.M | re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+([^;]+);", re.M)


def used_cells(netlist):
    cells = set()
    with open(netlist, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if "_ASAP7_75t_" in line:
                cells.update(match.group(0) for match in CELL.finditer(line))
    return cells


def known_modules(paths):
    modules = {}
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        for match in MODULE.finditer(text):
            ports = [name.strip() for name in (match.group(3) or "").split(",") if name.strip()]
            declarations = [(kind, [name.strip() for name in names.split(",")])
                            for kind, names in DECLARATION.findall(match.group(4))]
            modules[match.group(1)] = (ports, declarations)
    return modules


def wrapper(cell, base, ports, declarations):
    lines = [f"module {cell} ({', '.join(ports)});"]
    for kind, names in declarations:
        lines.append(f"  {kind} {', '.join(names)};")
    connections = ", ".join(f".{port}({port})" for port in ports)
    lines.append(f"  {base} rvt ({connections});")
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("models", nargs="+", help="RVT models and the physical-only cells")
    parser.add_argument("-o", "--output", required=True)
    arguments = parser.parse_args()

    modules = known_modules(arguments.models)
    wrappers = []
    missing = []
    for cell in sorted(used_cells(arguments.netlist)):
        if cell in modules:
            continue
        base = CELL.sub(lambda match: f"{match.group(1)}_ASAP7_75t_R", cell)
        if base not in modules:
            missing.append(cell)
            continue
        ports, declarations = modules[base]
        wrappers.append(wrapper(cell, base, ports, declarations))

    if missing:
        sys.exit(f"vt_cells: no RVT model for {', '.join(missing)}")

    banner = "// " + "=" * 77
    with open(arguments.output, "w", encoding="utf-8") as handle:
        handle.write(f"{banner}\n// vt_cells.v : written by dv/netlist/vt_cells.py\n{banner}\n\n")
        handle.write("`timescale 1ns / 10ps\n\n")
        for text in wrappers:
            handle.write(text + "\n\n")
    print(f"vt_cells: {len(wrappers)} cells of other Vt wrapped")


if __name__ == "__main__":
    main()

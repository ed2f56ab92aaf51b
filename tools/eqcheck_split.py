#!/usr/bin/env python3
# =============================================================================
# eqcheck_split.py : unit modules of a netlist, one proof each
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# Kept modules are named after their RTL module, with a hash for each set of
# parameters and a number for each variant that synthesis built apart
KEPT_NAME = re.compile(r"^(?P<module>[A-Za-z_]\w*?)(__[0-9a-f]{8})?(\$(?P<variant>\d+))?$")
INSTANCE = re.compile(r"^  (?P<module>[A-Za-z_][\w$]*) (?P<name>\\\S+ |[A-Za-z_]\w*) ?\($")
BOX_NOTE = re.compile(r"^// (?P<box>\S+): (?P<module>\w+) #\((?P<settings>.*)\)$")
BOX_SETTING = re.compile(r"\.(\w+)\(32'h([0-9a-f]+)\)")


def modules(path):
    name, lines = None, []
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                name, lines = line.split()[1].split("(")[0], [line]
            elif name is not None:
                lines.append(line)
                if line.startswith("endmodule"):
                    yield name, lines
                    name = None


# Parameters as the Makefile gives them: a hart count, NAME=VALUE,.. or -
def settings(text):
    found = {}
    for setting in text.split(","):
        if setting.isdigit():
            found["NUM_HARTS"] = int(setting)
        elif "=" in setting:
            name, value = setting.split("=")
            found[name] = int(value)
    return found


# The reference's box for each unit, by its parameters
def boxes_of(path, units):
    notes = []
    for line in open(path):
        note = BOX_NOTE.match(line.strip())
        if note:
            values = {name: int(value, 16) for name, value in BOX_SETTING.findall(note["settings"])}
            notes.append((note["box"], note["module"], values))
    boxes = {}
    for unit, (module, wanted) in units.items():
        fits = [box for box, name, values in notes
                if name == module and all(values.get(key) == value for key, value in wanted.items())]
        if not wanted and not fits:
            fits = [module]
        if len(fits) != 1:
            sys.exit(f"{path}: {len(fits)} boxes fit unit {unit}")
        boxes[unit] = fits[0]
    return boxes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--boxes", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--unit", action="append", required=True, help="name:module:parameters")
    args = parser.parse_args()

    units = {}
    for unit in args.unit:
        name, module, parameters = unit.split(":")
        units[name] = (module, settings(parameters))
    boxes = boxes_of(args.boxes, units)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Unit modules to files of their own, under names without a $
    found, top_lines = {}, None
    for name, lines in modules(args.netlist):
        if name == args.top:
            top_lines = lines
            continue
        match = KEPT_NAME.match(name)
        if not match or match["module"] not in {module for module, _ in units.values()}:
            sys.exit(f"{args.netlist}: module {name} is neither the top nor a unit")
        stem = name.replace("$", "_v")
        lines[0] = lines[0].replace(name, stem, 1)
        (out / f"{stem}.v").write_text("".join(lines))
        found[name] = (match["module"], stem)
    if top_lines is None:
        sys.exit(f"{args.netlist}: no module {args.top}")

    # Each instance is named u_<unit> and becomes the box of its unit
    unit_of, boxed = {}, []
    for line in top_lines:
        instance = INSTANCE.match(line)
        if instance and instance["module"] in found:
            module = instance["module"]
            leaf = instance["name"].strip().lstrip("\\").split(".")[-1]
            unit = leaf.removeprefix("u_")
            if unit not in units or units[unit][0] != found[module][0]:
                sys.exit(f"instance {instance['name'].strip()} of {module} is no unit of the list")
            if unit_of.setdefault(module, unit) != unit:
                sys.exit(f"{module} is instantiated as {unit_of[module]} and as {unit}")
            line = line.replace(module, boxes[unit], 1)
        boxed.append(line)
    (out / "top.v").write_text("".join(boxed))

    unused = sorted(set(found) - set(unit_of))
    if unused:
        sys.exit(f"modules without an instance in {args.top}: {' '.join(unused)}")
    missing = sorted(set(units) - set(unit_of.values()))
    if missing:
        sys.exit(f"units without a module in the netlist: {' '.join(missing)}")

    # One proof for each module: unit, or unit-N for the variants of one unit
    count = {}
    for module in found:
        count[unit_of[module]] = count.get(unit_of[module], 0) + 1
    seen = {}
    with open(out / "proofs.txt", "w") as proofs:
        for module in sorted(found, key=lambda name: (unit_of[name], found[name][1])):
            unit = unit_of[module]
            seen[unit] = seen.get(unit, 0) + 1
            proof = unit if count[unit] == 1 else f"{unit}-{seen[unit]}"
            proofs.write(f"{proof} {unit} {found[module][1]}\n")


if __name__ == "__main__":
    main()

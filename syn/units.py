#!/usr/bin/env python3
"""Cells and area per unit from a synth_stat.txt of a hierarchical run."""

import re
import sys

MODULE = re.compile(r"^=== (\S+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+) cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
SUBMODULES = re.compile(r"^\s+\d+\s+- submodules$")
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.]+)$")


SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")


def read_stat(path):
    """Return {module: [instance path, cells, macros, area]} and the
    submodules of every kept module as {module: [(submodule, count)]}.

    A black box instance has no area in the report and is left out of the
    cell count. A module that several instances share is named after the
    first of them.
    """
    local = {}
    children = {}
    name = None
    cell_list = False
    submodules = False
    with open(path, encoding="utf-8") as stat:
        for line in stat:
            line = line.rstrip("\n")
            if line.startswith("=== design hierarchy"):
                break
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                instance = name.split("$", 1)[1] if "$" in name else name
                local[name] = [instance, None, 0, None]
                children[name] = []
                cell_list = False
                submodules = False
                continue
            if name is None:
                continue
            match = CELLS.match(line)
            if match:
                local[name][1] = int(match.group(1))
                cell_list = True
                continue
            if SUBMODULES.match(line):
                cell_list = False
                submodules = True
                continue
            match = AREA.match(line)
            if match:
                if match.group(1) != name:
                    sys.exit(f"units: area line of {match.group(1)} inside {name}")
                local[name][3] = float(match.group(2))
                submodules = False
                continue
            match = SUBMODULE.match(line)
            if match and submodules:
                children[name].append((match.group(2), int(match.group(1))))
                continue
            match = CELL_TYPE.match(line)
            if match and cell_list:
                if match.group(2) == "-":
                    local[name][1] -= int(match.group(1))
                elif match.group(3).startswith("fake"):
                    local[name][2] += int(match.group(1))
    for name, (_, cells, _, area) in local.items():
        if cells is None or area is None:
            sys.exit(f"units: no cell count or area for {name} in {path}")
    if not local:
        sys.exit(f"units: no module found in {path}")
    for name, subs in children.items():
        for child, _ in subs:
            if child not in local:
                sys.exit(f"units: submodule {child} of {name} has no statistics in {path}")
    return local, children


def levels(instance):
    """Split an instance path into levels, each generate scope joined to the
    instance below it (g_chan[0].u_chan)."""
    result = []
    pending = ""
    for part in instance.split("."):
        if part.startswith("g_"):
            pending += part + "."
            continue
        result.append(pending + part)
        pending = ""
    if pending:
        result.append(pending.rstrip("."))
    return result


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: units.py synth_stat.txt [depth]")
    depth = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    local, children = read_stat(sys.argv[1])
    tops = [name for name, entry in local.items() if "." not in entry[0]]
    if len(tops) != 1:
        sys.exit(f"units: expected one top module, found {tops}")
    top = tops[0]

    # Count the instances of every module
    instances = dict.fromkeys(local, 0)

    def walk(name, factor):
        instances[name] += factor
        for child, count in children[name]:
            walk(child, factor * count)

    walk(top, 1)
    unused = [name for name, count in instances.items() if count == 0]
    if unused:
        sys.exit(f"units: modules outside the hierarchy of {top}: {unused}")

    # Sum every unit with the modules below it, over all instances
    units = {}
    unit_instances = {}
    for name, (instance, cells, macros, area) in local.items():
        unit = ".".join(levels(instance)[: depth + 1])
        total = units.setdefault(unit, [0, 0, 0.0])
        total[0] += cells * instances[name]
        total[1] += macros * instances[name]
        total[2] += area * instances[name]
        if instance == unit:
            unit_instances[unit] = instances[name]

    print(f"{'unit':48} {'instances':>9} {'cells':>9} {'macros':>6} {'area_um2':>10}")
    grand = [0, 0, 0.0]
    for unit in sorted(units, key=lambda name: (name != local[top][0], name)):
        cells, macros, area = units[unit]
        label = unit if unit != local[top][0] else f"{unit} (own logic)"
        count = unit_instances.get(unit, "-")
        print(f"{label:48} {count:>9} {cells:9d} {macros:6d} {area:10.0f}")
        for index, value in enumerate((cells, macros, area)):
            grand[index] += value
    print(f"{'total':48} {'':>9} {grand[0]:9d} {grand[1]:6d} {grand[2]:10.0f}")


if __name__ == "__main__":
    main()

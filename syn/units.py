#!/usr/bin/env python3
"""Cells and area per unit from a synth_stat.txt of a hierarchical run."""

import re
import sys

MODULE = re.compile(r"^=== (\S+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+) cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
SUBMODULES = re.compile(r"^\s+\d+\s+- submodules$")
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.]+)$")


def read_stat(path):
    """Return {instance path: [cells, macros, area]} of every kept module.

    A black box instance has no area in the report and is left out of the
    cell count.
    """
    local = {}
    name = None
    cell_list = False
    with open(path, encoding="utf-8") as stat:
        for line in stat:
            line = line.rstrip("\n")
            if line.startswith("=== design hierarchy"):
                break
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                instance = name.split("$", 1)[1] if "$" in name else name
                local[instance] = [None, 0, None]
                cell_list = False
                continue
            if name is None:
                continue
            match = CELLS.match(line)
            if match:
                local[instance][0] = int(match.group(1))
                cell_list = True
                continue
            if SUBMODULES.match(line):
                cell_list = False
                continue
            match = AREA.match(line)
            if match:
                if match.group(1) != name:
                    sys.exit(f"units: area line of {match.group(1)} inside {name}")
                local[instance][2] = float(match.group(2))
                continue
            match = CELL_TYPE.match(line)
            if match and cell_list:
                if match.group(2) == "-":
                    local[instance][0] -= int(match.group(1))
                elif match.group(3).startswith("fake"):
                    local[instance][1] += int(match.group(1))
    for instance, (cells, _, area) in local.items():
        if cells is None or area is None:
            sys.exit(f"units: no cell count or area for {instance} in {path}")
    if not local:
        sys.exit(f"units: no module found in {path}")
    return local


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: units.py synth_stat.txt [depth]")
    depth = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    local = read_stat(sys.argv[1])
    tops = [name for name in local if "." not in name]
    if len(tops) != 1:
        sys.exit(f"units: expected one top module, found {tops}")
    top = tops[0]

    # Sum every unit with the modules below it
    units = {}
    for instance, (cells, macros, area) in local.items():
        parts = instance.split(".")
        unit = ".".join(parts[: depth + 1])
        total = units.setdefault(unit, [0, 0, 0.0])
        total[0] += cells
        total[1] += macros
        total[2] += area

    print(f"{'unit':40} {'cells':>9} {'macros':>6} {'area_um2':>10}")
    grand = [0, 0, 0.0]
    for unit in sorted(units, key=lambda name: (name != top, name)):
        cells, macros, area = units[unit]
        label = unit if unit != top else f"{top} (own logic)"
        print(f"{label:40} {cells:9d} {macros:6d} {area:10.0f}")
        for index, value in enumerate((cells, macros, area)):
            grand[index] += value
    print(f"{'total':40} {grand[0]:9d} {grand[1]:6d} {grand[2]:10.0f}")


if __name__ == "__main__":
    main()

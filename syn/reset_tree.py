#!/usr/bin/env python3
"""Reset tree model for the pre-placement timing of the engine."""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\S+)\s*\(")
INPUT = re.compile(r"^\s+input\s+(?:\[[^]]*\]\s+)?(\\\S+|\S+)\s*;")
OUTPUT = re.compile(r"^\s+output\s+(?:\[[^]]*\]\s+)?(\\\S+|\S+)\s*;")
INSTANCE = re.compile(r"^  (\\\S+|\S+)\s+(\\\S+ |\S+)\s*\($")
PIN = re.compile(r"^(\s+)\.(\w+)\((.*)\)(,?)$")
ASSIGN = re.compile(r"^\s+assign\s+(.*)=(.*);$")

# Output pins of the ASAP7 cells
CELL_OUTPUTS = {"Y", "Q", "QN", "CON", "SN", "GCLK"}
BUFFER = re.compile(r"^(BUFx\w+|HB\dxp67)_ASAP7_75t_R$")


def net_key(text):
    """Net name of a pin connection, without the trailing space of an
    escaped identifier."""
    return text.strip()


class Module:
    def __init__(self, name, start):
        self.name = name
        self.start = start
        self.end = None
        self.inputs = set()
        self.outputs = set()
        self.cells = []  # (type, name, first line, last line, {pin: line})


def read_netlist(lines):
    modules = {}
    current = None
    cell = None
    for index, line in enumerate(lines):
        if current is None:
            match = MODULE.match(line)
            if match:
                current = Module(match.group(1), index)
            continue
        if line.startswith("endmodule"):
            current.end = index
            modules[current.name] = current
            current = None
            continue
        if cell is not None:
            match = PIN.match(line)
            if match:
                cell[4][match.group(2)] = index
                continue
            if line.strip() == ");":
                cell[3] = index
                current.cells.append(cell)
                cell = None
                continue
            sys.exit(f"reset_tree: unexpected line {index + 1}: {line}")
        match = INPUT.match(line)
        if match:
            current.inputs.add(net_key(match.group(1)))
            continue
        match = OUTPUT.match(line)
        if match:
            current.outputs.add(net_key(match.group(1)))
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in ("input", "output", "wire", "reg"):
            cell = [match.group(1), match.group(2).strip(), index, None, {}]
    return modules


def pin_net(lines, index):
    return net_key(PIN.match(lines[index]).group(3))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="aq_top")
    parser.add_argument("--root", default="core_rst_n", help="reset net of the top module")
    parser.add_argument("--port", default="rst_n", help="reset port of the modules below it")
    parser.add_argument("--fanout", type=int, default=8)
    parser.add_argument("--cell", default="BUFx4_ASAP7_75t_R")
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as netlist:
        lines = netlist.read().split("\n")
    modules = read_netlist(lines)
    if args.top not in modules:
        sys.exit(f"reset_tree: no module {args.top} in {args.netlist}")

    # Find the modules that take the reset
    replace = {}
    insert = {}
    dropped = {}
    summary = []
    for module in modules.values():
        if module.name == args.top:
            root = args.root
        elif args.port in module.inputs:
            root = args.port
        else:
            continue

        # Collect the reset nets through the synthesized buffers
        tree = {root}
        buffers = set()
        grown = True
        while grown:
            grown = False
            for cell in module.cells:
                kind, _, first, last, pins = cell
                if first in buffers or not BUFFER.match(kind) or "A" not in pins or "Y" not in pins:
                    continue
                if pin_net(lines, pins["A"]) in tree:
                    tree.add(pin_net(lines, pins["Y"]))
                    buffers.add(first)
                    dropped[first] = last
                    grown = True
        for index in range(module.start, module.end):
            match = ASSIGN.match(lines[index])
            if match and (net_key(match.group(1)) in tree or net_key(match.group(2)) in tree):
                sys.exit(f"reset_tree: {module.name} assigns a reset net on line {index + 1}")
        if tree & module.outputs:
            sys.exit(f"reset_tree: {module.name} drives a reset net out of a port")

        # Collect every load of those nets
        loads = []
        for kind, _, first, _, pins in module.cells:
            if first in buffers:
                continue
            child = modules.get(kind)
            for pin, index in pins.items():
                if pin_net(lines, index) not in tree:
                    continue
                if child is not None:
                    if pin in child.outputs:
                        continue
                elif pin in CELL_OUTPUTS:
                    continue
                loads.append(index)
        if not loads:
            continue

        # Build a balanced tree over the loads
        # A module's reset port drives one buffer, so no buffer drives more
        # than the given fanout in pins, across module boundaries too. At the
        # top the synchronizer drives the first level.
        single = module.name != args.top
        sources = []
        nodes = [("pin", index) for index in loads]
        depth = 0
        while True:
            depth += 1
            parents = []
            for group in range(0, len(nodes), args.fanout):
                net = f"rst_tree_{depth}_{len(parents)}"
                for kind, index in nodes[group : group + args.fanout]:
                    if kind == "pin":
                        match = PIN.match(lines[index])
                        replace[index] = f"{match.group(1)}.{match.group(2)}({net}){match.group(4)}"
                    else:
                        sources[index][0] = net
                sources.append([None, net])
                parents.append(("cell", len(sources) - 1))
            if len(parents) == 1 or (len(parents) <= args.fanout and not single):
                break
            nodes = parents
        for _, index in parents:
            sources[index][0] = root
        text = []
        for source, net in sources:
            text.append(f"  wire {net};")
            text.append(f"  {args.cell} {net}_buf (")
            text.append(f"    .A({source}),")
            text.append(f"    .Y({net})")
            text.append("  );")
        insert[module.end] = text
        summary.append((module.name, len(loads), len(buffers), depth))

    # Write the copy without the synthesized reset buffers
    with open(args.output, "w", encoding="utf-8") as output:
        skip_until = -1
        for index, line in enumerate(lines):
            if index in dropped:
                skip_until = dropped[index]
            if index <= skip_until:
                continue
            if index in insert:
                output.write("\n".join(insert[index]) + "\n")
            output.write(replace.get(index, line))
            if index < len(lines) - 1:
                output.write("\n")

    # Report the trees
    print(f"reset_tree: {len(summary)} modules, fanout {args.fanout}, {args.cell}")
    for name, count, removed, depth in sorted(summary, key=lambda entry: -entry[1]):
        print(f"  {name}: {count} loads, {removed} synthesized buffers removed, {depth} levels")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Generate the class-write table of the two-group Type-1 test (run from the repository root).

The eight classes of CFN_TWO_GROUP are bits of an 8-bit vector, classes 0 to 3
forming group A and 4 to 7 group B. A step writes one class, so it flips one
bit. The neighborhood with base class x holds x and the four classes of the
other group, and each of the eight must see all 160 arcs of its 5-bit graph.

A step that flips bit k of group A covers one arc of the neighborhood of base
k and one arc of each neighborhood of group B. The search picks, for every
class k, a bijection f_k from the three other bits of its own group to the
eight antipodal pairs of the other group's four bits, and allows a flip of k
exactly where the other group's value lies in the pair f_k gives. Those flips
cover every arc once, and they come in both directions, so the allowed edges
form an undirected graph whose doubled edges have an Eulerian circuit when the
graph is connected. When the best graph found has two parts, one more edge
between them, walked both ways, costs two extra steps.
"""

import random
import sys
from pathlib import Path

GROUP_BITS = 4
CLASSES = 2 * GROUP_BITS
NEIGHBORHOOD_ARCS = 5 * 32
TARGET_STEPS = 258
OUT = Path("rtl/dgen/aq_two_group_table.sv")
DOC = Path("build/two_group_table.txt")


def other_bits(value, skip):
    # Pack the three bits of a 4-bit value other than bit skip
    packed = 0
    position = 0
    for bit in range(GROUP_BITS):
        if bit != skip:
            packed |= ((value >> bit) & 1) << position
            position += 1
    return packed


def antipodal(value):
    return value if value < 8 else value ^ 0xF


def edges_of(maps):
    # Allowed flips as undirected edges of the 8-cube
    edges = set()
    for node in range(1 << CLASSES):
        low = node & 0xF
        high = node >> GROUP_BITS
        for k in range(GROUP_BITS):
            if antipodal(high) == maps[k][other_bits(low, k)]:
                edges.add((min(node, node ^ (1 << k)), max(node, node ^ (1 << k))))
            if antipodal(low) == maps[GROUP_BITS + k][other_bits(high, k)]:
                bit = 1 << (GROUP_BITS + k)
                edges.add((min(node, node ^ bit), max(node, node ^ bit)))
    return edges


def parts_of(edges):
    parent = {}

    def find(node):
        parent.setdefault(node, node)
        while parent[node] != node:
            parent[node] = parent[parent[node]]
            node = parent[node]
        return node

    for a, b in edges:
        parent[find(a)] = find(b)
    parts = {}
    for node in list(parent):
        parts.setdefault(find(node), []).append(node)
    return sorted(parts.values(), key=len, reverse=True)


def search(seed, limit):
    # Anneal the bijections towards a graph of at most two parts
    rng = random.Random(seed)
    maps = [rng.sample(range(8), 8) for _ in range(CLASSES)]
    score = len(parts_of(edges_of(maps)))
    temperature = 2.0
    for _ in range(limit):
        if score <= 2:
            return maps
        table = maps[rng.randrange(CLASSES)]
        i, j = rng.sample(range(8), 2)
        table[i], table[j] = table[j], table[i]
        trial = len(parts_of(edges_of(maps)))
        if trial <= score or rng.random() < pow(2.718281828, (score - trial) / temperature):
            score = trial
        else:
            table[i], table[j] = table[j], table[i]
        temperature = max(0.05, temperature * 0.9998)
    return None


def circuit_of(edges, start):
    # Hierholzer's method on the doubled edges, lowest neighbor first
    out = {}
    for a, b in edges:
        out.setdefault(a, []).append(b)
        out.setdefault(b, []).append(a)
    for node in out:
        out[node].sort(reverse=True)
    stack = [start]
    circuit = []
    while stack:
        node = stack[-1]
        if out[node]:
            stack.append(out[node].pop())
        else:
            circuit.append(stack.pop())
    circuit.reverse()
    return circuit


def check(classes):
    # Replay the class writes and collect the arcs of every neighborhood
    vector = 0
    seen = [set() for _ in range(CLASSES)]
    for cls in classes:
        for base in range(CLASSES):
            group = range(GROUP_BITS, CLASSES) if base < GROUP_BITS else range(GROUP_BITS)
            members = [base] + list(group)
            if cls in members:
                node = sum(((vector >> m) & 1) << i for i, m in enumerate(members))
                seen[base].add((node, members.index(cls)))
        vector ^= 1 << cls
    for base in range(CLASSES):
        if len(seen[base]) != NEIGHBORHOOD_ARCS:
            raise SystemExit(f"neighborhood of class {base} saw {len(seen[base])} arcs")
    return vector


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else OUT

    # Search seeds in order until the graph joins with at most one extra edge
    for seed in range(1, 200):
        print(f"two-group: searching with seed {seed}", flush=True)
        maps = search(seed, 60000)
        if maps is None:
            continue
        edges = edges_of(maps)
        parts = parts_of(edges)
        if len(parts) == 2:
            where = {node: index for index, part in enumerate(parts) for node in part}
            joins = sorted((a, a ^ (1 << bit)) for a in where for bit in range(CLASSES)
                           if where.get(a ^ (1 << bit), where[a]) != where[a])
            if not joins:
                continue
            edges.add(tuple(sorted(joins[0])))
        break
    else:
        raise SystemExit("no sequence found")

    # Walk from the lowest node and shift the walk so that it starts at vector 0
    start = min(node for edge in edges for node in edge)
    nodes = [node ^ start for node in circuit_of(edges, start)]
    classes = [(a ^ b).bit_length() - 1 for a, b in zip(nodes, nodes[1:])]
    if check(classes) != 0:
        raise SystemExit("walk does not return to vector 0")
    print(f"two-group: {len(classes)} class writes, every neighborhood saw all "
          f"{NEIGHBORHOOD_ARCS} arcs")
    if len(classes) != TARGET_STEPS:
        print(f"two-group: {len(classes)} writes instead of {TARGET_STEPS}")
    if len(classes) % 2:
        raise SystemExit("odd number of writes does not fill the pairs")

    pairs = [(classes[i], classes[i + 1]) for i in range(0, len(classes), 2)]
    lines = [
        "// Two-group Type-1 class writes",
        "// Generated by scripts/gen_two_group.py. Do not edit; run the script again.",
        "",
        "module aq_two_group_table",
        "  import aq_pkg::*;",
        "(",
        "    input  logic [PAT_IDX_W-1:0] i_index,",
        "    input  logic                 i_half,",
        "    output logic [          2:0] o_class,",
        "    output logic                 o_valid",
        ");",
        "",
        "  logic [1:0][2:0] entry;",
        "",
        "  // Entry i holds the writes 2i - 1 (half 0) and 2i (half 1)",
        "  always_comb begin",
        "    o_valid = 1'b1;",
        "    unique case (i_index)",
    ]
    for index, (first, second) in enumerate(pairs, start=1):
        lines.append(f"      8'd{index}: entry = {{3'd{second}, 3'd{first}}};")
    lines += [
        "      default: begin",
        "        entry   = '0;",
        "        o_valid = 1'b0;",
        "      end",
        "    endcase",
        "    o_class = entry[i_half];",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out.write_text("\n".join(lines))
    print(f"two-group: wrote {out} with {len(pairs)} entries")

    # Table for the documentation, eight entries a line
    DOC.parent.mkdir(parents=True, exist_ok=True)
    rows = []
    for first in range(0, len(pairs), 8):
        chunk = pairs[first:first + 8]
        cells = " ".join(f"{a}{b}" for a, b in chunk)
        rows.append(f"{first + 1:3d}-{first + len(chunk):3d}  {cells}")
    DOC.write_text("\n".join(rows) + "\n")
    print(f"two-group: wrote {DOC}")


if __name__ == "__main__":
    sys.exit(main())

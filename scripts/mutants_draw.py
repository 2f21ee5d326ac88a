#!/usr/bin/env python3
"""Mutant table draw

Usage: mutants_draw.py COUNT [UNIT,UNIT,...] [--since COMMIT]

Draws one-line RTL faults for the mutation run and appends them to
dv/mutants/table.tsv. Lines are drawn with shuf from a fixed random source,
half from control logic and half from datapath lines, spread over the units
that have a bench of their own. Each line's fault is the first operator of a
fixed list that applies to it. Existing rows are kept; later draws only add.
With --since, only lines added or changed after COMMIT can be drawn.
"""

import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")

# Unit folder and the bench that must catch its mutants
UNITS = {
    "access": "unit_access",
    "repair": "unit_repair",
    "prog": "unit_prog_check",
    "seq": "unit_seq",
    "agen": "unit_agen",
    "dgen": "unit_dgen",
    "sched": "unit_sched",
    "cmp": "unit_cmp",
    "log": "unit_log",
    "ra": "unit_ra",
    "disp": "unit_disp",
}

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"\(!", "("),
    ("drop-invert", r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|stall|hold|grant|gnt)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|assert|a_|cover|\$|input|output|logic|localparam|parameter|typedef|import|module|end|`)")


# Collect the RTL lines added or changed after a commit
def changed_lines(since):
    result = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    changed = set()
    path = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, length = int(added.group(1)), int(added.group(2) or 1)
            changed.update(f"{path}:{number}" for number in range(first, first + length))
    return changed


def candidate_lines(units, allowed=None):
    control, datapath = [], []
    for unit in units:
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join(folder, name)
            in_checks = False
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if "ifndef SYNTHESIS" in text:
                        in_checks = True
                    if in_checks:
                        if "`endif" in text:
                            in_checks = False
                        continue
                    if SKIP.match(text) or not any(re.search(op[1], text) for op in OPERATORS):
                        continue
                    entry = f"rtl/{unit}/{name}:{number}"
                    if allowed is not None and entry not in allowed:
                        continue
                    (control if CONTROL.search(text) else datapath).append(entry)
    return control, datapath


def shuffled(entries, seed_name):
    seed = os.path.join(ROOT, "dv", "mutants", seed_name)
    result = subprocess.run(["shuf", f"--random-source={seed}"], input="\n".join(entries),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def main():
    args = sys.argv[1:]
    allowed = None
    if "--since" in args:
        at = args.index("--since")
        allowed = changed_lines(args[at + 1])
        del args[at:at + 2]
    count = int(args[0]) if args else 30
    units = args[1].split(",") if len(args) > 1 else sorted(UNITS)
    existing = []
    notes = ["# id\tline\tkind\toperator\told text\tnew text\ttest"]
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            lines = [line.rstrip("\n") for line in handle if line.strip()]
        existing = [line for line in lines if not line.startswith("#")]
        notes = [line for line in lines if line.startswith("#")]
    taken = {row.split("\t")[1] for row in existing}
    control, datapath = candidate_lines(units, allowed)
    picks = []
    for pool, seed in ((shuffled(control, "seed_control"), "c"), (shuffled(datapath, "seed_datapath"), "d")):
        for entry in pool:
            # Odd counts give the extra row to the datapath pool
            quota = count // 2 if seed == "c" else count - count // 2
            if len([p for p in picks if p[0] == seed]) >= quota:
                break
            if entry in taken:
                continue
            picks.append((seed, entry))
    rows = list(existing)
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    for kind, entry in picks:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        operator, new = mutate(text)
        unit = path.split("/")[1]
        rows.append("\t".join([f"M{next_id:02d}", entry, "control" if kind == "c" else "datapath",
                               operator, text.strip(), new.strip(), UNITS[unit]]))
        next_id += 1
    with open(TABLE, "w") as handle:
        handle.write("\n".join(notes) + "\n")
        handle.write("\n".join(rows) + "\n")
    print(f"mutants: table has {len(rows)} rows ({len(rows) - len(existing)} drawn now)")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Coverage report

Usage: coverage_report.py MERGED_DAT

Prints line and branch coverage of the RTL from the merged Verilator data,
after the exclusions of dv/cov/exclusions.tsv, and every cover-point bin of
the cover modules. Fails below the line or branch target, and on any bin not
reached that dv/cov/unreached.tsv does not list with a reason.
"""

import collections
import fnmatch
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = os.path.join(ROOT, "dv", "cov", "exclusions.tsv")
UNREACHED = os.path.join(ROOT, "dv", "cov", "unreached.tsv")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
NO_POINTS = "no points"


def read_table(path, fields):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            row = line.rstrip("\n").split("\t")
            if len(row) != fields or not row[-1].strip():
                raise ValueError(f"{path}:{number}: expected {fields} fields with a reason")
            rows.append(row)
    return rows


def rtl_path(path):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    return path if path.startswith("rtl/") else None


def points(path):
    """Yield the fields and count of every coverage point in a data file"""
    with open(path, errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\001")[1:]:
                name, _, value = item.partition("\002")
                fields[name] = value
            yield fields, int(count)


def span(text, first):
    """Expand a line list such as 117,119,126-131"""
    numbers = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def read_lines(path):
    """Return {file: {line: hits}} and {file: {branch arm: hits}} for the RTL, over instances"""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for fields, count in points(path):
        source = rtl_path(fields.get("f", ""))
        if source is None:
            continue
        first = int(fields.get("l", "0"))
        kind = fields.get("t")
        if kind in ("line", "branch"):
            for number in span(fields.get("S"), first):
                lines[source][number] = lines[source].get(number, 0) + count
        # Case items and else-if arms are line points, yet they are branch arms too
        if kind == "branch" or fields.get("o") in ("case", "elsif"):
            arm = (first, fields.get("n"), fields.get("o"))
            branches[source][arm] = branches[source].get(arm, 0) + count
    return lines, branches


def read_bins(path):
    """Return {bin name: hits} for every cover-point bin, summed over instances"""
    bins = collections.Counter()
    for fields, count in points(path):
        if fields.get("t") != "covergroup":
            continue
        group = fields.get("page", "").split("/")[-1]
        source = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
        point = fields.get("h", "").split(".", 1)[-1]
        bins[f"{source}.{group}.{point}"] += count
    return bins


def main():
    dat = sys.argv[1]
    try:
        exclusions = read_table(EXCLUSIONS, 3)
        unreached = {row[0]: row[1] for row in read_table(UNREACHED, 2)}
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    lines, branches = read_lines(dat)
    if not lines:
        print("coverage: no RTL line in the coverage data")
        return 1

    # Every module file of the small build must have data, else a bench ran without coverage
    # A file listed with "no points" must have none, so that the row goes when code arrives.
    absent = []
    empty = {pattern: reason for pattern, text, reason in exclusions if text == NO_POINTS}
    for pattern in sorted(empty):
        if pattern in lines:
            print(f"coverage: {pattern} is listed as holding no coverage point, yet has"
                  f" {len(lines[pattern])} lines with points")
            absent.append(pattern)
        elif not os.path.isfile(os.path.join(ROOT, pattern)):
            print(f"coverage: {pattern} is listed as holding no coverage point but does not exist")
            absent.append(pattern)
        else:
            print(f"coverage: no coverage point in {pattern}, as listed: {empty[pattern]}")
    with open(os.path.join(ROOT, "rtl", "aq_small.f")) as handle:
        names = [name for name in handle.read().split() if name.startswith("rtl/")]
    for name in names:
        if name in lines or name in empty or any(text == "*" and fnmatch.fnmatch(name, pattern)
                                                 for pattern, text, _reason in exclusions):
            continue
        with open(os.path.join(ROOT, name)) as handle:
            if not re.search(r"^\s*module\s", handle.read(), flags=re.M):
                continue
        absent.append(name)
    for name in absent:
        print(f"coverage: no coverage data for {name}")

    # Drop excluded lines and their branches
    excluded_lines = collections.Counter()
    line_hit = line_total = branch_hit = branch_total = 0
    per_file = []
    for path in sorted(lines):
        source = open(os.path.join(ROOT, path)).read().split("\n")
        skip = set()
        for pattern, text, _reason in exclusions:
            if text == NO_POINTS or not fnmatch.fnmatch(path, pattern):
                continue
            for number in set(lines[path]) | {arm[0] for arm in branches[path]}:
                if text == "*" or (number <= len(source) and text in source[number - 1]):
                    skip.add(number)
                    excluded_lines[(pattern, text)] += 1
        kept = {n: h for n, h in lines[path].items() if n not in skip}
        arms = {k: h for k, h in branches[path].items() if k[0] not in skip}
        if not kept and not arms:
            continue
        file_hit = sum(1 for h in kept.values() if h > 0)
        arm_hit = sum(1 for h in arms.values() if h > 0)
        line_hit += file_hit
        line_total += len(kept)
        branch_hit += arm_hit
        branch_total += len(arms)
        missed = sorted(n for n, h in kept.items() if h == 0)
        per_file.append((path, file_hit, len(kept), arm_hit, len(arms), missed))

    print("coverage: RTL file, lines hit of lines, branches hit of branches")
    for path, file_hit, file_total, arm_hit, arm_total, missed in per_file:
        shown = ",".join(str(n) for n in missed[:12]) + (" ..." if len(missed) > 12 else "")
        print(f"coverage:   {path} {file_hit}/{file_total} lines, {arm_hit}/{arm_total} branches"
              + (f", lines not hit: {shown}" if missed else ""))
    for pattern, text, reason in exclusions:
        if text == NO_POINTS:
            continue
        count = excluded_lines[(pattern, text)]
        print(f"coverage: excluded {count} lines of {pattern} ({text}): {reason}")

    # Cover points
    bins = read_bins(dat)
    open_bins = []
    print(f"coverage: {len(bins)} cover-point bins")
    for name in sorted(bins):
        hits = bins[name]
        if hits > 0:
            state = f"hit {hits}"
        elif name in unreached:
            state = f"not reached, listed: {unreached[name]}"
        else:
            state = "NOT REACHED"
            open_bins.append(name)
        print(f"coverage:   {name} {state}")
    for name in sorted(set(unreached) - set(bins)):
        print(f"coverage: listed bin {name} is not in the data")
        open_bins.append(name)
    for name in sorted(name for name in unreached if bins.get(name, 0) > 0):
        print(f"coverage: listed bin {name} is reached now and can leave the list")

    line_share = 100.0 * line_hit / line_total if line_total else 0.0
    branch_share = 100.0 * branch_hit / branch_total if branch_total else 0.0
    reached = sum(1 for hits in bins.values() if hits > 0)
    print(f"coverage: lines {line_hit} of {line_total}, {line_share:.2f} % (target {LINE_TARGET} %)")
    print(f"coverage: branches {branch_hit} of {branch_total}, {branch_share:.2f} %"
          f" (target {BRANCH_TARGET} %)")
    print(f"coverage: cover-point bins {reached} of {len(bins)} reached,"
          f" {len(open_bins)} not reached and not listed")
    failures = 0
    failures += line_share < LINE_TARGET
    failures += branch_share < BRANCH_TARGET
    failures += len(open_bins) > 0 or not bins
    failures += len(absent) > 0
    print(f"{4 - failures} passed, {failures} failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Coverage report

Usage: coverage_report.py MERGED_DAT
       coverage_report.py --write-new-lines

Prints line and branch coverage of the RTL from the merged Verilator data,
after the exclusions of dv/cov/exclusions.tsv, the same figures over the RTL
lines added or changed since release 1.0, and every cover-point bin of the
cover modules. Fails below the line or branch target of either, and on any
bin not reached that dv/cov/unreached.tsv does not list with a reason.
The new lines come from dv/cov/new_rtl_lines.tsv, which --write-new-lines
writes from git diff.
"""

import collections
import fnmatch
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = os.path.join(ROOT, "dv", "cov", "exclusions.tsv")
UNREACHED = os.path.join(ROOT, "dv", "cov", "unreached.tsv")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
NO_POINTS = "no points"

# Release 1.0 RTL, the base of the new-RTL figure
NEW_RTL_BASE = "2fe422c766d032ec4c36118ad13a0eede5ad0fff"
NEW_RTL_NAME = NEW_RTL_BASE[:7]
NEW_LINES = os.path.join(ROOT, "dv", "cov", "new_rtl_lines.tsv")
NEW_LINES_NAME = "dv/cov/new_rtl_lines.tsv"
REGENERATE = "make new-rtl-lines"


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


def git(*args):
    return subprocess.run(["git", "-C", ROOT] + list(args), capture_output=True, text=True)


def diff_lines():
    """Return {file: lines} of rtl/ added or changed since NEW_RTL_BASE, or None and the reason"""
    diff = git("diff", "-U0", "--no-color", "--no-ext-diff", "--no-renames", "--src-prefix=a/",
               "--dst-prefix=b/", NEW_RTL_BASE, "--", "rtl")
    if diff.returncode != 0:
        return None, f"git diff against {NEW_RTL_NAME} failed: {diff.stderr.strip()}"

    # Take the new-side line range of every hunk
    # A file that only lost lines keeps an empty set, so that the list still names it.
    changed = {}
    path = None
    previous = ""
    for text in diff.stdout.splitlines():
        header = text.startswith("+++ ") and previous.startswith("--- ")
        previous = text
        if header:
            path = text[6:] if text.startswith("+++ b/") else None
            if path:
                changed.setdefault(path, set())
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first = int(hunk.group(1))
            count = int(hunk.group(2) if hunk.group(2) is not None else 1)
            changed[path].update(range(first, first + count))
    if not any(changed.values()):
        return None, f"git diff against {NEW_RTL_NAME} shows no added or changed line in rtl/"
    return changed, None


def history():
    """Return True with NEW_RTL_BASE an ancestor of HEAD, False without it, None otherwise"""
    found = git("rev-parse", "--verify", "--quiet", f"{NEW_RTL_BASE}^{{commit}}")
    if found.returncode != 0:
        if git("rev-parse", "--is-shallow-repository").stdout.strip() == "true":
            return False, f"the clone is shallow and lacks commit {NEW_RTL_NAME}"
        return False, f"the history of {ROOT} lacks commit {NEW_RTL_NAME}"
    if git("merge-base", "--is-ancestor", NEW_RTL_BASE, "HEAD").returncode != 0:
        return None, f"commit {NEW_RTL_NAME} is not an ancestor of HEAD"
    return True, None


def file_hash(path):
    try:
        with open(os.path.join(ROOT, path), "rb") as handle:
            return hashlib.sha256(handle.read()).hexdigest()
    except FileNotFoundError:
        return "missing"


def tree_hash():
    """Hash the path and content hash of every tracked file under rtl/"""
    listed = git("ls-files", "-z", "--", "rtl")
    if listed.returncode != 0:
        raise OSError(f"git ls-files failed: {listed.stderr.strip()}")
    digest = hashlib.sha256()
    for path in sorted(name for name in listed.stdout.split("\0") if name):
        digest.update(f"{path}\0{file_hash(path)}\n".encode())
    return digest.hexdigest()


def ranges(numbers):
    """Write a line set as 12-15,40, or - when it is empty"""
    parts = []
    for number in sorted(numbers):
        if parts and number == parts[-1][1] + 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ",".join(f"{low}-{high}" if high > low else str(low) for low, high in parts) or "-"


def write_new_lines():
    present, note = history()
    if not present:
        print(f"coverage: cannot write {NEW_LINES_NAME}, because {note}")
        return 1
    changed, error = diff_lines()
    if changed is None:
        print(f"coverage: cannot write {NEW_LINES_NAME}, because {error}")
        return 1
    rows = [f"rtl/\t{tree_hash()}\t-"]
    rows += [f"{path}\t{file_hash(path)}\t{ranges(changed[path])}" for path in sorted(changed)]
    with open(NEW_LINES, "w") as handle:
        handle.write(f"# Generated by {REGENERATE} (python3 scripts/coverage_report.py"
                     " --write-new-lines), do not edit\n"
                     f"# Lines of rtl/ added or changed since {NEW_RTL_BASE}, taken from\n"
                     f"# git diff -U0 {NEW_RTL_NAME} -- rtl/ as file, SHA-256 of its content and"
                     " line ranges (- for none).\n"
                     "# The rtl/ row hashes the path and SHA-256 of every tracked file under"
                     " rtl/.\n")
        handle.write("\n".join(rows) + "\n")
    total = sum(len(lines) for lines in changed.values())
    print(f"coverage: wrote {NEW_LINES_NAME}, {total} lines in {len(changed)} files changed"
          f" since {NEW_RTL_NAME}")
    return 0


def read_new_lines():
    """Return {file: lines}, {file: SHA-256} and the tree hash of the committed list"""
    changed = {}
    hashes = {}
    tree = None
    for path, digest, text in read_table(NEW_LINES, 3):
        if path == "rtl/":
            tree = digest
            continue
        changed[path] = set() if text == "-" else span(text, 0)
        hashes[path] = digest
    if tree is None:
        raise ValueError(f"{NEW_LINES_NAME} has no rtl/ row")
    return changed, hashes, tree


def changed_lines():
    """Return {file: lines} of the new RTL from the committed list, or None and the reason"""
    stale = f"{NEW_LINES_NAME} is stale, regenerate it with {REGENERATE}"
    try:
        changed, hashes, tree = read_new_lines()
        present, note = history()
        current_tree = tree_hash()
    except (OSError, ValueError) as error:
        return None, f"cannot check {NEW_LINES_NAME}: {error}"
    if present is None:
        return None, note

    # Compare the content of every listed file and of the whole of rtl/
    problems = [f"{path} has changed since {NEW_LINES_NAME} was written"
                for path in sorted(hashes) if file_hash(path) != hashes[path]]
    if current_tree != tree and not problems:
        problems.append(f"a file under rtl/ that {NEW_LINES_NAME} does not list was added,"
                        " removed or changed since the list was written")

    # Compare the list with git diff where the history allows it
    if present:
        print(f"coverage: new RTL lines from {NEW_LINES_NAME}, checked against git diff"
              f" {NEW_RTL_NAME} and by content hash")
        now, error = diff_lines()
        if now is None:
            return None, error
        for path in sorted(set(now) | set(changed)):
            if path not in changed:
                problems.append(f"{path} has changed since {NEW_RTL_NAME} but is not listed")
            elif path not in now:
                problems.append(f"{path} is listed but git diff shows no change in it")
            else:
                if now[path] - changed[path]:
                    problems.append(f"{path} has changed lines that the list lacks:"
                                    f" {ranges(now[path] - changed[path])}")
                if changed[path] - now[path]:
                    problems.append(f"{path} has listed lines that git diff shows unchanged:"
                                    f" {ranges(changed[path] - now[path])}")
    else:
        print(f"coverage: {note}, so the new RTL lines come from {NEW_LINES_NAME}, checked by"
              " content hash only")
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        return None, stale
    return changed, None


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
    if sys.argv[1:] == ["--write-new-lines"]:
        return write_new_lines()
    if len(sys.argv) != 2 or sys.argv[1].startswith("-"):
        print(__doc__.strip())
        return 2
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

    # Find the lines of the new RTL
    changed, git_error = changed_lines()
    new_hit = new_total = new_arm_hit = new_arm_total = 0
    new_missed = []

    # Drop excluded lines and their branches
    excluded_lines = collections.Counter()
    line_hit = line_total = branch_hit = branch_total = 0
    per_file = []
    measured = set()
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
        measured.add(path)
        file_hit = sum(1 for h in kept.values() if h > 0)
        arm_hit = sum(1 for h in arms.values() if h > 0)
        line_hit += file_hit
        line_total += len(kept)
        branch_hit += arm_hit
        branch_total += len(arms)
        missed = sorted(n for n, h in kept.items() if h == 0)
        per_file.append((path, file_hit, len(kept), arm_hit, len(arms), missed))

        # Count the new lines and the arms that begin on them
        if changed is not None and path in changed:
            new_lines = {n: h for n, h in kept.items() if n in changed[path]}
            new_arms = {k: h for k, h in arms.items() if k[0] in changed[path]}
            new_hit += sum(1 for h in new_lines.values() if h > 0)
            new_total += len(new_lines)
            new_arm_hit += sum(1 for h in new_arms.values() if h > 0)
            new_arm_total += len(new_arms)
            lines_out = sorted(n for n, h in new_lines.items() if h == 0)
            arms_out = sorted({k[0] for k, h in new_arms.items() if h == 0})
            if lines_out or arms_out:
                new_missed.append((path, lines_out, arms_out))

    # Name the changed source files that the data does not measure
    if changed is not None:
        for path in sorted(changed):
            if path.endswith(".sv") and path not in measured:
                print(f"coverage: {path} has lines changed since {NEW_RTL_NAME} but no"
                      " measured line, so the new-RTL figure leaves it out")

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

    # List the new lines and branch lines that no test reached
    for path, lines_out, arms_out in new_missed:
        if lines_out:
            print(f"coverage: new lines not hit in {path}: {','.join(map(str, lines_out))}")
        if arms_out:
            print(f"coverage: new branch arms not hit in {path} on lines"
                  f" {','.join(map(str, arms_out))}")

    line_share = 100.0 * line_hit / line_total if line_total else 0.0
    branch_share = 100.0 * branch_hit / branch_total if branch_total else 0.0
    new_share = 100.0 * new_hit / new_total if new_total else 0.0
    new_arm_share = 100.0 * new_arm_hit / new_arm_total if new_arm_total else 0.0
    reached = sum(1 for hits in bins.values() if hits > 0)
    print(f"coverage: lines {line_hit} of {line_total}, {line_share:.2f} % (target {LINE_TARGET} %)")
    print(f"coverage: branches {branch_hit} of {branch_total}, {branch_share:.2f} %"
          f" (target {BRANCH_TARGET} %)")
    if changed is None:
        print(f"coverage: new RTL since {NEW_RTL_NAME} NOT MEASURED: {git_error}")
    else:
        for kind, hit, total, share, target in (
                ("lines", new_hit, new_total, new_share, LINE_TARGET),
                ("branches", new_arm_hit, new_arm_total, new_arm_share, BRANCH_TARGET)):
            if total:
                print(f"coverage: new RTL since {NEW_RTL_NAME}, {kind} {hit} of {total},"
                      f" {share:.2f} % (target {target} %)")
            else:
                print(f"coverage: new RTL since {NEW_RTL_NAME}, {kind} NOT MEASURED: no point of"
                      " the data lies on a changed line")
    print(f"coverage: cover-point bins {reached} of {len(bins)} reached,"
          f" {len(open_bins)} not reached and not listed")
    failures = 0
    failures += line_share < LINE_TARGET
    failures += branch_share < BRANCH_TARGET
    failures += new_share < LINE_TARGET
    failures += new_arm_share < BRANCH_TARGET
    failures += len(open_bins) > 0 or not bins
    failures += len(absent) > 0
    print(f"{6 - failures} passed, {failures} failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

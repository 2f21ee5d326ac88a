#!/usr/bin/env python3
"""Mutation run

Usage: mutants_run.py [--check] [ID ...]

Every row of dv/mutants/table.tsv is applied to its own copy of the tree and
run against the one test its row names: a unit bench (unit_<bench>) in the
small build, or one top-level test of the small build (top:<test>). A row is
killed when its test fails after a clean build, and a test is stopped at its
first reported failure. A build error, a missing
line, a time-out or a test that fails on the unmutated tree fails the run,
and so does a survivor that is not waived in dv/mutants/waivers.tsv.
A survivor named in dv/mutants/known_survivors.tsv, a row whose waiver would
pass the waiver limit, is reported apart as a known issue and counted neither
as killed nor as waived.
With --check the rows are only located and applied, nothing is built.
"""

import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
KNOWN = os.path.join(ROOT, "dv", "mutants", "known_survivors.tsv")
OUT = os.path.join(ROOT, "build", "mutants")
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "480"))
SEARCH_WINDOW = 80
COPY_FOLDERS = ["rtl", "dv", "scripts"]
MAX_WAIVERS = 2
POLL = 2
# A bench's FAIL line, a result line with failures or a fatal stop ends the test early
FAILURE = re.compile(r"^\s*FAIL[ :]|^\d+ passed, [1-9]\d* failed|%Fatal:", re.M)
# Baseline seconds of each unit bench in the small build, to start the longest first
BENCH_SECONDS = {"seq": 135, "access": 115, "prog_check": 105, "sched": 100, "log": 90,
                 "agen": 75, "cmp": 70, "ra": 65}

# Restrict every unit bench to the small build
SMALL_ONLY = {
    "BUILDS": "small",
    "ACCESS_BUILDS": "small",
    "RA_BUILDS": "small",
    "REPAIR_BUILDS": "small",
    "SCHED_BUILDS": "small",
}


def read_rows(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def locate(lines, number, old):
    """Return the index of the line nearest to the recorded number that holds the old text"""
    recorded = number - 1
    for distance in range(SEARCH_WINDOW + 1):
        for index in (recorded - distance, recorded + distance):
            if 0 <= index < len(lines) and old in lines[index]:
                return index
    return None


def apply_row(row, copy):
    """Mutate one line in the copy; return (found line number, message) or (None, reason)"""
    _ident, line, _kind, _operator, old, new, _test = row[:7]
    path, number = line.rsplit(":", 1)
    target = os.path.join(copy, path)
    if not os.path.exists(target):
        return None, f"{path} is gone"
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, int(number), old)
    if index is None:
        return None, f"old text not within {SEARCH_WINDOW} lines of {line}"
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    moved = "" if index + 1 == int(number) else f", moved from line {number}"
    return index + 1, f"{path}:{index + 1}{moved}"


def make_copy(name):
    copy = os.path.join(OUT, "trees", name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in COPY_FOLDERS:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    return copy


def test_command(test):
    if test.startswith("unit_"):
        bench = test[len("unit_"):]
        script = os.path.join("dv", "unit", bench, "run.sh")
        return script, ["bash", script], dict(SMALL_ONLY)
    if test.startswith("top:"):
        script = os.path.join("dv", "top", "run.sh")
        extra = {"BUILDS": "small", "TOP_TESTS": test[len("top:"):], "TOP_OPT": "-O0",
                 "BUILD_JOBS": "2", "TOP_JOBS": "1"}
        return script, ["bash", script], extra
    return None, None, None


def build_failed(copy):
    """Tell a compile error from a failing test"""
    for log in glob.glob(os.path.join(copy, "build", "**", "build.log"), recursive=True):
        with open(log, errors="replace") as handle:
            if "%Error" in handle.read():
                return True
    return False


def failure_seen(log):
    """Tell whether the test has already reported a failure, so the rest need not run"""
    with open(log, errors="replace") as handle:
        text = handle.read()
    return bool(FAILURE.search(text))


def run_test(name, test, row=None):
    """Run one test in a fresh copy, mutated by row when given; return (verdict, detail, seconds)"""
    start = time.time()
    copy = make_copy(name)
    detail = ""
    if row is not None:
        found, detail = apply_row(row, copy)
        if found is None:
            shutil.rmtree(copy, ignore_errors=True)
            return "line-gone", detail, 0
    script, command, extra = test_command(test)
    if command is None or not os.path.exists(os.path.join(copy, script)):
        shutil.rmtree(copy, ignore_errors=True)
        return "no-test", f"no test {test}", 0
    log = os.path.join(OUT, f"{name}.log")
    env = dict(os.environ)
    env.update(extra)
    # Run the test in its own process group, so that a time-out also stops the compilers and the
    # simulation below it
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, stdin=subprocess.DEVNULL, start_new_session=True)
        returncode = None
        stopped = False
        while returncode is None and time.time() - start < TIMEOUT and not stopped:
            try:
                returncode = process.wait(timeout=POLL)
            except subprocess.TimeoutExpired:
                stopped = failure_seen(log)
        if returncode is None:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
    if stopped:
        verdict = "failed"
    elif returncode is None:
        verdict = "time-out"
    elif build_failed(copy):
        verdict = "build-error"
    elif returncode == 0:
        verdict = "passed"
    else:
        verdict = "failed"
    shutil.rmtree(copy, ignore_errors=True)
    return verdict, detail, time.time() - start


def main():
    args = sys.argv[1:]
    check_only = "--check" in args
    selected = [arg for arg in args if arg != "--check"]
    rows = read_rows(TABLE)
    if not rows:
        print("mutants: the mutant table is missing or empty")
        return 1
    if any(len(row) < 7 for row in rows):
        print("mutants: a table row has fewer than seven fields")
        return 1
    unknown = [ident for ident in selected if ident not in {row[0] for row in rows}]
    if unknown:
        print(f"mutants: no such row: {' '.join(unknown)}")
        return 1
    if selected:
        rows = [row for row in rows if row[0] in selected]
    waivers = {row[0]: row[1] for row in read_rows(WAIVERS) if len(row) > 1 and row[1].strip()}
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    known = {}
    if os.path.exists(KNOWN):
        known = {row[0]: row[1] for row in read_rows(KNOWN) if len(row) > 1 and row[1].strip()}
    overlap = sorted(set(known) & set(waivers))
    if overlap:
        print(f"mutants: {' '.join(overlap)} both waived and listed as known survivors")
        return 1
    os.makedirs(OUT, exist_ok=True)

    # Locate every row first, so a moved or missing line shows before anything is built
    problems = []
    for row in rows:
        copy = os.path.join(OUT, "trees", "locate")
        shutil.rmtree(copy, ignore_errors=True)
        os.makedirs(copy)
        path = row[1].rsplit(":", 1)[0]
        os.makedirs(os.path.dirname(os.path.join(copy, path)), exist_ok=True)
        if os.path.exists(os.path.join(ROOT, path)):
            shutil.copy(os.path.join(ROOT, path), os.path.join(copy, path))
        found, detail = apply_row(row, copy)
        script, _command, _extra = test_command(row[6])
        if found is None:
            problems.append(row[0])
            print(f"mutants: {row[0]} line-gone ({detail})")
        elif script is None or not os.path.exists(os.path.join(ROOT, script)):
            problems.append(row[0])
            print(f"mutants: {row[0]} names no test that exists ({row[6]})")
        else:
            print(f"mutants: {row[0]} at {detail}, test {row[6]}")
        shutil.rmtree(copy, ignore_errors=True)
    if check_only:
        print(f"{len(rows) - len(problems)} passed, {len(problems)} failed")
        return 0 if not problems else 1

    # Run every test once unmutated beside the rows, so that a kill means the mutant was seen
    tests = sorted({row[6] for row in rows})
    jobs = int(os.environ.get("MUTANT_JOBS", str(len(os.sched_getaffinity(0)) or 2)))
    print(f"mutants: {len(rows)} rows and {len(tests)} baselines, {jobs} at a time", flush=True)
    started = time.time()
    work = [("base_" + test.replace(":", "_"), test, None) for test in tests]
    work += [(row[0], row[6], row) for row in rows]
    # Start the longest tests first, a top-level test before any bench
    work.sort(key=lambda item: -1000 if item[1].startswith("top:")
              else -BENCH_SECONDS.get(item[1][len("unit_"):], 60))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, *item): item for item in work}
        for future in concurrent.futures.as_completed(futures):
            name, test, row = futures[future]
            verdict, detail, seconds = future.result()
            if row is not None and verdict == "failed":
                verdict = "killed"
            elif row is not None and verdict == "passed":
                verdict = "survived"
            results[name] = verdict
            where = f", {detail}" if detail else ""
            print(f"mutants: {name} {verdict} by {test} in {seconds:.0f} s{where}", flush=True)

    # Tally
    failures = []
    for test in tests:
        name = "base_" + test.replace(":", "_")
        if results.get(name) != "passed":
            failures.append(name)
            print(f"mutants: {test} does not pass on the unmutated tree ({results.get(name)})")
    killed = 0
    waived = 0
    known_survived = []
    for row in rows:
        verdict = results.get(row[0])
        if verdict == "killed":
            killed += 1
        elif verdict == "survived" and row[0] in waivers:
            waived += 1
            print(f"mutants: {row[0]} survived and is waived: {waivers[row[0]]}")
        elif verdict == "survived" and row[0] in known:
            known_survived.append(row[0])
            print(f"mutants: {row[0]} survived, a known issue: {known[row[0]]}")
        else:
            failures.append(row[0])
    with open(os.path.join(OUT, "results.tsv"), "w") as handle:
        for row in rows:
            handle.write(f"{row[0]}\t{results.get(row[0], 'not-run')}\t{row[6]}\n")
    elapsed = time.time() - started
    print(f"mutants: {killed} killed, {waived} waived, known survivors: "
          f"{' '.join(known_survived) or 'none'}, failing: {' '.join(failures) or 'none'}"
          f" ({elapsed:.0f} s)")
    print(f"{killed + waived} passed, {len(failures)} failed")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())

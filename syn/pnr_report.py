#!/usr/bin/env python3
"""Layout figures per unit."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
REPORTS = "reports/asap7/aquileia/base"
LOGS = "logs/asap7/aquileia/base"
KEYS = (
    "cells",
    "macros",
    "area",
    "utilization",
    "setup_wns_WC",
    "setup_tns_WC",
    "hold_wns_BC",
    "hold_tns_BC",
    "macro_hold_BC",
    "unrouted",
    "design_is_routed",
    "ports_without_delays",
    "reset_setup_WC",
    "reset_hold_BC",
    "tck_clock",
)
COLUMNS = (
    ("build", 5),
    ("unit", 16),
    ("commit", 9),
    ("cells", 7),
    ("area", 8),
    ("util", 5),
    ("WC_wns", 8),
    ("WC_tns", 9),
    ("BC_wns", 7),
    ("BC_tns", 7),
    ("mhold", 6),
    ("rst_WC", 7),
    ("cdc_WC", 7),
    ("drc", 5),
    ("unrtd", 5),
    ("result", 0),
)


def read_units(path):
    """Return the (build, top) pairs of the unit list."""
    units = []
    for line in path.read_text(encoding="utf-8").splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 2 or fields[0] not in ("large", "small"):
            sys.exit(f"pnr_report: cannot parse '{line}' in {path}")
        units.append((fields[0], fields[1]))
    return units


def read_check(path):
    """Return the values of aq_pnr.txt, or an error string."""
    if not path.is_file():
        return None, f"no {path.name}, the layout checks did not run"
    values = {}
    ended = False
    for line in path.read_text(encoding="utf-8").splitlines():
        fields = line.split()
        if fields == ["end"]:
            ended = True
        elif len(fields) == 2:
            values[fields[0]] = fields[1]
        else:
            return None, f"unparsed line '{line}' in {path.name}"
    if not ended:
        return None, f"{path.name} stops before its end"
    missing = [key for key in KEYS if key not in values]
    if missing:
        return None, f"{path.name} lacks {', '.join(missing)}"
    return values, None


def count_drc(run):
    """Return the router's violation count, or an error string."""
    report = run / REPORTS / "5_route_drc.rpt"
    log = run / LOGS / "5_2_route.log"
    if not report.is_file():
        return None, "no 5_route_drc.rpt, detailed routing did not report"
    if not log.is_file():
        return None, "no 5_2_route.log"
    listed = len(re.findall(r"^\s*violation type:", report.read_text(encoding="utf-8"), re.MULTILINE))
    counts = re.findall(r"Number of violations = (\d+)", log.read_text(encoding="utf-8"))
    if not counts:
        return None, "no violation count in 5_2_route.log"
    if int(counts[-1]) != listed:
        return None, f"5_2_route.log ends with {counts[-1]} violations, 5_route_drc.rpt lists {listed}"
    return listed, None


def check_synthesis(run):
    """Return the failures found in the synthesis reports, or an error string."""
    check = run / REPORTS / "synth_check.txt"
    stat = run / REPORTS / "synth_stat.txt"
    if not check.is_file() or not stat.is_file():
        return None, "no synth_check.txt or synth_stat.txt"
    problems = re.search(r"Found and reported (\d+) problems", check.read_text(encoding="utf-8"))
    if not problems:
        return None, "no problem count in synth_check.txt"
    failures = []
    if int(problems.group(1)):
        failures.append(f"{problems.group(1)} synthesis check problems")
    # Yosys only warns about latches, so look for the ASAP7 latch cells
    if re.search(r"\bD[HL]Lx\d+_ASAP7", stat.read_text(encoding="utf-8")):
        failures.append("latches")
    return failures, None


def judge(values, drc):
    """Return the list of failed requirements."""
    failures = []
    for key, label in (("setup_wns_WC", "WC setup"), ("hold_wns_BC", "BC hold")):
        if values[key] == "none":
            failures.append(f"no {label} path")
        elif float(values[key]) < 0:
            failures.append(label)
    for key, label in (("reset_setup_WC", "rst_n setup at WC"), ("reset_hold_BC", "rst_n hold at BC")):
        if values[key] == "none":
            failures.append(f"{label} not timed")
        elif float(values[key]) < 0:
            failures.append(label)
    if values["tck_clock"] == "1":
        for key in ("crossing_tck_clk_WC", "crossing_clk_tck_WC"):
            value = values.get(key, "none")
            if value == "none":
                failures.append(f"{key} not timed")
            elif float(value) < 0:
                failures.append(key)
    if values["macro_hold_BC"] != "none" and float(values["macro_hold_BC"]) < 0:
        failures.append("macro hold")
    if drc:
        failures.append("DRC")
    if int(values["unrouted"]) or values["design_is_routed"] != "1":
        failures.append("unrouted")
    if int(values["ports_without_delays"]):
        failures.append("port delays")
    return failures


def unit_row(runs, build, top):
    """Return the columns of one unit and its result."""
    run = runs / f"{build}_{top}_pnr"
    head = [build, top]
    commit_file = run / "commit.txt"
    commit = commit_file.read_text(encoding="utf-8").split()[0] if commit_file.is_file() else "?"
    head.append(commit)
    if not run.is_dir():
        return head, None, f"FAILED no layout run in {run}"
    check = run / REPORTS / "aq_pnr.txt"
    values, error = read_check(check)
    if error:
        return head, None, f"FAILED {error}"
    # Refuse the checks of an earlier run in the same folder
    if commit_file.is_file() and check.stat().st_mtime < commit_file.stat().st_mtime:
        return head, None, "FAILED aq_pnr.txt is older than the run that started last in this folder"
    drc, error = count_drc(run)
    if error:
        return head, None, f"FAILED {error}"
    synthesis, error = check_synthesis(run)
    if error:
        return head, None, f"FAILED {error}"
    failures = synthesis + judge(values, drc)
    result = "pass" if not failures else "FAILED " + ", ".join(failures)
    if commit == "?":
        result = "FAILED no commit.txt" if not failures else result + ", no commit.txt"
    mhold = values["macro_hold_BC"]
    crossing = [values.get(key, "none") for key in ("crossing_tck_clk_WC", "crossing_clk_tck_WC")]
    crossing = "-" if values["tck_clock"] != "1" else min(crossing, key=lambda v: float("inf") if v == "none" else float(v))
    figures = [
        values["cells"],
        f"{float(values['area']):.0f}",
        f"{float(values['utilization']):.2f}",
        values["setup_wns_WC"],
        values["setup_tns_WC"],
        values["hold_wns_BC"],
        values["hold_tns_BC"],
        "-" if mhold == "none" else mhold,
        values["reset_setup_WC"],
        crossing,
        str(drc),
        values["unrouted"],
    ]
    return head, figures, result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="build:top pairs, every unit of syn/pnr_units.txt by default")
    parser.add_argument("--runs", type=pathlib.Path, default=ROOT / "syn" / "build", help="folder of the run folders")
    args = parser.parse_args()
    if args.units:
        units = [tuple(unit.split(":", 1)) for unit in args.units]
    else:
        units = read_units(ROOT / "syn" / "pnr_units.txt")

    # Print one line per unit
    print(" ".join(f"{name:{width}}" for name, width in COLUMNS).rstrip())
    status = 0
    for build, top in units:
        head, figures, result = unit_row(args.runs, build, top)
        if figures is None:
            figures = ["-"] * (len(COLUMNS) - 4)
        if result != "pass":
            status = 1
        cells = head + figures + [result]
        print(" ".join(f"{cell:{width}}" for cell, (_, width) in zip(cells, COLUMNS)).rstrip())
    sys.exit(status)


if __name__ == "__main__":
    main()

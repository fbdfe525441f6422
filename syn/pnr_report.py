#!/usr/bin/env python3
"""Unit layout report"""

import argparse
import glob
import os
import re
import sys

# Slack lines of checks.txt by their report column
SLACKS = {
    f"{check}_slack_{corner}": (check, corner, f"{column}_{corner}")
    for corner in ("WC", "BC")
    for check, column in (("setup", "setup"), ("hold", "hold"), ("recovery", "rec"), ("removal", "rem"))
}
CHECK_KEYS = list(SLACKS) + ["signal_nets", "unrouted_nets", "route_drc", "cells", "result"]
STEPS = ["synthesis", "layout", "checks", "equivalence"]
LINE = re.compile(r"^(\S+) (\S+)(?: (\S+))?$")
COLUMNS = [
    ("unit", 15),
    ("synth", 9),
    ("routed", 9),
    ("no_wire", 8),
    ("drc", 6),
    ("setup_WC", 9),
    ("hold_WC", 8),
    ("rec_WC", 8),
    ("rem_WC", 8),
    ("setup_BC", 9),
    ("hold_BC", 8),
    ("rec_BC", 8),
    ("rem_BC", 8),
    ("equiv", 8),
    ("result", 7),
]


class Unreadable(Exception):
    """A report that is missing or holds a line the script cannot read."""


def read_pairs(path):
    """Return the name and value fields of every line of a report."""
    if not os.path.isfile(path):
        raise Unreadable(f"{os.path.basename(path)} is missing")
    pairs = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line:
                continue
            match = LINE.match(line)
            if not match:
                raise Unreadable(f"{os.path.basename(path)}:{number} cannot be read")
            pairs[match.group(1)] = match.groups()[1:]
    return pairs


def number(text, name):
    try:
        return float(text)
    except ValueError:
        raise Unreadable(f"{name} is not a number ({text})") from None


def unit_row(unit, folder):
    """Fill one unit's fields, and give its result and the reasons it fails."""
    row = {name: "-" for name, _ in COLUMNS}
    row["unit"] = unit
    if not os.path.isdir(folder):
        row["equiv"] = "not run"
        row["result"] = "not run"
        return row, []
    reasons = []

    # Read the outcome of each step
    try:
        steps = read_pairs(os.path.join(folder, "steps.txt"))
        for step in STEPS:
            if step not in steps:
                reasons.append(f"no outcome of {step}")
            elif steps[step][0] != "pass":
                reasons.append(f"{step} failed")
    except Unreadable as error:
        steps = {}
        reasons.append(str(error))
    if "synthesis" in steps and steps["synthesis"][1]:
        row["synth"] = steps["synthesis"][1]
    if "equivalence" in steps:
        row["equiv"] = "proved" if steps["equivalence"][0] == "pass" else "failed"
    else:
        row["equiv"] = "missing"

    # Read the routed checks and apply the pass rule again
    try:
        checks = read_pairs(os.path.join(folder, "checks.txt"))
        missing = [key for key in CHECK_KEYS if key not in checks]
        if missing:
            raise Unreadable("checks.txt lacks " + ", ".join(missing))
        row["routed"] = checks["cells"][0]
        row["no_wire"] = checks["unrouted_nets"][0]
        row["drc"] = checks["route_drc"][0]
        for key, (check, corner, column) in SLACKS.items():
            row[column] = checks[key][0]
            if checks[key][0] == "none":
                reasons.append(f"no {check} check timed at {corner}")
            elif number(checks[key][0], key) < 0:
                reasons.append(f"{check} slack at {corner} is negative")
        if number(row["no_wire"], "unrouted_nets") != 0:
            reasons.append("nets without wire")
        if number(row["drc"], "route_drc") != 0:
            reasons.append("router violations")
        if checks["result"][0] != "pass":
            reasons.append("checks report a failure")
    except Unreadable as error:
        reasons.append(str(error))

    row["result"] = "fail" if reasons else "pass"
    return row, sorted(set(reasons), key=reasons.index)


def format_row(row):
    return " ".join(str(row[name]).ljust(width) for name, width in COLUMNS).rstrip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl", help="folder of the unit file lists")
    parser.add_argument("--pnr", default="build/pnr", help="folder of the unit layouts")
    args = parser.parse_args()

    # List the units by their file lists
    units = sorted(
        os.path.basename(path)[:-2] for path in glob.glob(os.path.join(args.rtl, "*", "fxn_*.f"))
    )
    if not units:
        print(f"pnr report: error: no unit file lists under {args.rtl}", file=sys.stderr)
        return 1
    print(f"pnr report: {len(units)} units, layouts read from {args.pnr}")
    print(format_row({name: name for name, _ in COLUMNS}))

    # Print one line a unit, with the reasons below a failing one
    counts = {"pass": 0, "fail": 0, "not run": 0}
    for unit in units:
        row, reasons = unit_row(unit, os.path.join(args.pnr, unit))
        counts[row["result"]] += 1
        print(format_row(row))
        for reason in reasons:
            print(f"    {unit}: {reason}")

    print(f"pnr report: {counts['pass']} passed, {counts['fail']} failed, {counts['not run']} not run")
    return 0 if counts["pass"] == len(units) else 1


if __name__ == "__main__":
    sys.exit(main())

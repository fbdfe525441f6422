#!/usr/bin/env python3
"""Pick top-level tests greedily, by points per CPU second, until they hit every point of a run."""

import argparse
import glob
import os
import re
import sys

from coverage_summary import COVER_LINE, read_points

TOP_FILE = re.compile(r"^fxn_tb-(.+)-seed\d+-\d+\.dat$")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage_dir", help="output folder of one make coverage run")
    args = parser.parse_args()

    # Read the points each test hit, unit benches as one fixed entry each
    hits = {}
    fixed = []
    for path in sorted(glob.glob(os.path.join(args.coverage_dir, "data", "*.dat"))):
        match = TOP_FILE.match(os.path.basename(path))
        name = match.group(1) if match else "unit:" + os.path.basename(path).split("-")[0]
        if not match:
            fixed.append(name)
        points = hits.setdefault(name, set())
        for fields, count in read_points(path):
            if count > 0 and fields.get("f", "").startswith("rtl/"):
                points.add(tuple(fields.get(key, "") for key in ("f", "l", "t", "page", "o", "n")))
    if not hits:
        sys.exit(f"error: no coverage files in {args.coverage_dir}/data")

    # Add the cover points of each log and the CPU seconds of each run
    cpu = {name: 0.0 for name in fixed}
    for name in hits:
        if name in cpu:
            continue
        result = os.path.join(args.coverage_dir, "test", name, "result")
        with open(result, encoding="utf-8") as handle:
            cpu[name] = float(handle.read().split()[2])
        with open(os.path.join(args.coverage_dir, "test", name, "sim.log"), errors="replace") as handle:
            for line in handle:
                match = COVER_LINE.match(line)
                if match and int(match.group(2)) > 0:
                    hits[name].add(("cover", match.group(1)))

    # Take the test that adds the most points per CPU second until none adds any
    wanted = set().union(*hits.values())
    have = set().union(*(hits[name] for name in fixed))
    chosen = []
    while have != wanted:
        best = max((name for name in hits if name not in chosen and name not in fixed),
                   key=lambda name: len(hits[name] - have) / (cpu[name] + 2.0))
        added = len(hits[best] - have)
        chosen.append(best)
        have |= hits[best]
        print(f"{best} adds {added} points in {cpu[best]:.1f} CPU s, "
              f"{sum(cpu[name] for name in chosen):.1f} s so far", file=sys.stderr)
    for name in chosen:
        print(name)


if __name__ == "__main__":
    main()

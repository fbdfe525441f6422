#!/usr/bin/env python3
"""Line and branch coverage per RTL unit from a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import os
import re
import sys

CHECKER_START = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
CHECKER_END = re.compile(r"^\s*`endif\b")
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)\s*$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_NAMES = re.compile(r"function\s+void\s+cover_names\b.*?names\s*=\s*'\{(.*?)\};", re.S)


class Unparsed(Exception):
    """A line of an input that the summary cannot read."""


def read_points(path):
    """Yield the fields and count of every coverage point, and fail on a line it cannot read."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                raise Unparsed(f"{path}:{number}: not a coverage point: {line[:120]}")
            key, count = match.group(1), match.group(2)
            fields = {}
            for item in key.split("\001"):
                if "\002" in item:
                    name, value = item.split("\002", 1)
                    fields[name] = value
            yield fields, int(count)


def span_lines(span, first):
    """Source lines that a line point covers, such as 5,11 or 17-20."""
    numbers = set()
    for item in span.split(","):
        low, _, high = item.partition("-")
        if low.isdigit():
            numbers.update(range(int(low), int(high or low) + 1))
    return numbers or {int(first)}


def checker_lines(path, cache={}):
    """Lines of a source file that lie between `ifndef SYNTHESIS and its `endif."""
    if path in cache:
        return cache[path]
    lines = set()
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            depth = 0
            inside = False
            for number, text in enumerate(handle, 1):
                if not inside and CHECKER_START.match(text):
                    inside = True
                    depth = 0
                elif inside and re.match(r"^\s*`if(n)?def\b", text):
                    depth += 1
                elif inside and CHECKER_END.match(text):
                    if depth == 0:
                        inside = False
                    else:
                        depth -= 1
                if inside:
                    lines.add(number)
    except OSError:
        pass
    cache[path] = lines
    return lines


def read_cover_points(folder):
    """Hits of every cover point that the tests print, summed, with the tests that hit each."""
    hits = {}
    tests = collections.defaultdict(list)
    for name in sorted(os.listdir(folder)):
        log = os.path.join(folder, name, "sim.log")
        if not os.path.isfile(log):
            continue
        with open(log, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if not line.startswith("COVER"):
                    continue
                match = COVER_LINE.match(line)
                if not match:
                    raise Unparsed(f"{log}: cover line not understood: {line.strip()[:120]}")
                point, count = match.group(1), int(match.group(2))
                hits[point] = hits.get(point, 0) + count
                if count > 0:
                    tests[point].append(name)
    return hits, tests


def read_cover_names(path):
    """Names of the test plan's cover points, from the bench's cover_names function."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        match = COVER_NAMES.search(handle.read())
    if not match:
        raise Unparsed(f"{path}: no cover_names list found")
    names = re.findall(r'"([^"]+)"', match.group(1))
    if not names:
        raise Unparsed(f"{path}: the cover_names list is empty")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage file")
    parser.add_argument("--exclusions", required=True, help="exclusion list")
    parser.add_argument("--tests", help="folder of test logs that print COVER lines")
    parser.add_argument("--cover-points", help="bench source whose cover_names function lists the cover points")
    parser.add_argument("--missed", help="file to list every line and branch that no test hit")
    parser.add_argument("--minimum", type=float, default=0.0,
                        help="least line and branch coverage of all units together, in percent")
    args = parser.parse_args()

    # Read the exclusions
    patterns = []
    reasons = []
    with open(args.exclusions, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            patterns.append(pattern)
            reasons.append((pattern, reason.strip()))

    # Join the points of every instance of a source location
    hits = {}
    excluded = collections.Counter()
    for fields, count in read_points(args.coverage):
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        rule = next((p for p in patterns if p != "ifndef-synthesis" and fnmatch.fnmatch(path, p)), None)
        if rule is None and "ifndef-synthesis" in patterns:
            if int(fields.get("l", "0")) in checker_lines(path):
                rule = "ifndef-synthesis"
        if rule is not None:
            excluded[rule] += 1
            continue
        # Every point counts the source lines of its span, and branch points count once more
        for number in span_lines(fields.get("S", ""), fields.get("l", "0")):
            key = ("line", path, number)
            hits[key] = hits.get(key, 0) + count
        if kind == "branch":
            key = (kind, path, fields.get("l"), fields.get("n"), fields.get("o"))
            hits[key] = hits.get(key, 0) + count

    # List what no test hit, by file and line
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for key in sorted(hits, key=lambda key: (key[1], int(key[2]), key[0])):
                if hits[key] == 0:
                    handle.write(f"{key[1]}:{key[2]} {key[0]}\n")

    # Sum up per unit
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for key, count in hits.items():
        kind, path = key[0], key[1]
        parts = path.split("/")
        unit = parts[1] if len(parts) > 2 else "rtl"
        units[unit][kind][1] += 1
        if count > 0:
            units[unit][kind][0] += 1

    def percent(pair):
        return f"{100.0 * pair[0] / pair[1]:5.1f}%" if pair[1] else "    -"

    print("Line and branch coverage per unit, all tests merged")
    print()
    print(f"{'unit':<13} {'lines hit':>11} {'line':>7} {'branches hit':>13} {'branch':>7}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        figures = units[unit]
        for kind in total:
            total[kind][0] += figures[kind][0]
            total[kind][1] += figures[kind][1]
        print(f"{'rtl/' + unit + '/':<13} {figures['line'][0]:>5}/{figures['line'][1]:<5} "
              f"{percent(figures['line']):>7} {figures['branch'][0]:>6}/{figures['branch'][1]:<6} "
              f"{percent(figures['branch']):>7}")
    print(f"{'all':<13} {total['line'][0]:>5}/{total['line'][1]:<5} {percent(total['line']):>7} "
          f"{total['branch'][0]:>6}/{total['branch'][1]:<6} {percent(total['branch']):>7}")
    print()
    print("Exclusions")
    for pattern, reason in reasons:
        print(f"  {pattern}: {reason} ({excluded[pattern]} points)")

    # Fail below the minimum or on a cover point that no test hit
    status = 0
    for kind in total:
        if total[kind][1] == 0:
            print(f"error: the coverage file holds no {kind} point of the RTL")
            status = 1
    for kind in total:
        hit, count = total[kind]
        if count and 100.0 * hit / count < args.minimum:
            print(f"error: {kind} coverage {100.0 * hit / count:.1f}% is below {args.minimum:g}%")
            status = 1
    if args.tests:
        hits, tests = read_cover_points(args.tests)
        print()
        print("Cover points, hits summed over all tests")
        print()
        print(f"{'point':<36} {'hits':>7}  tests")
        for point, count in hits.items():
            names = tests[point]
            shown = ", ".join(names[:4]) + (f" and {len(names) - 4} more" if len(names) > 4 else "")
            print(f"{point:<36} {count:>7}  {shown}")
        if not hits:
            print("error: no test printed a cover point")
            status = 1
        if args.cover_points:
            for point in read_cover_names(args.cover_points):
                if point not in hits:
                    print(f"error: cover point {point} of the test plan was printed by no test")
                    status = 1
        for point, count in hits.items():
            if count == 0:
                print(f"error: cover point {point} was never hit")
                status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Unparsed, ValueError, OSError) as error:
        print(f"error: {error}")
        sys.exit(1)

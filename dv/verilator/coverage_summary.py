#!/usr/bin/env python3
"""Line and branch coverage per RTL unit from a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import glob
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

ENTRY_KEYS = ("file", "rule", "at", "from", "lines", "span", "arm", "class", "reason")
ARMS = ("if", "else", "elsif", "case", "block", "cond_then", "cond_else")
CLASSES = ("not-taped-out", "checker", "fixed-state", "configuration", "earlier-check", "bounded-wait",
           "stream-order", "interface")
BLOCK_OPEN = re.compile(r"\b(begin|case|casez|casex)\b")
BLOCK_CLOSE = re.compile(r"\b(end|endcase)\b")


class Exclusion:
    """One stanza of the exclusion list."""

    def __init__(self, origin, fields):
        self.origin = origin
        self.fields = fields
        self.file = fields.get("file", "")
        self.rule = fields.get("rule", "")
        self.arm = fields.get("arm", "")
        self.kind = fields.get("class", "")
        self.reason = fields.get("reason", "")
        self.lines = {}
        self.taken = collections.Counter()
        self.matched = 0

    @property
    def unreachable(self):
        """Entries that name lines claim that no test can hit them, so a hit is an error."""
        return "at" in self.fields or "lines" in self.fields

    def label(self):
        if self.rule:
            return self.rule
        if not self.unreachable:
            return self.file
        where = []
        for path in sorted(self.lines):
            numbers = sorted(self.lines[path])
            span = f"{numbers[0]}" if len(numbers) == 1 else f"{numbers[0]}-{numbers[-1]}"
            where.append(f"{path}:{span}")
        text = ", ".join(where) or self.file
        if self.arm:
            text += f" {self.arm}"
        return text


def strip_comment(text):
    return re.sub(r"//.*", "", text)


def block_end(lines, start):
    """Last line of the begin-end block or case that opens on line start, counted from 1."""
    first = strip_comment(lines[start - 1])
    first = re.sub(r"^\s*end\b", "", first)
    if not BLOCK_OPEN.search(first):
        return start
    depth = 0
    for number in range(start, len(lines) + 1):
        text = strip_comment(lines[number - 1])
        if number == start:
            text = first
        for token in re.finditer(r"\b(begin|case|casez|casex|end|endcase)\b", text):
            if token.group(1) in ("end", "endcase"):
                depth -= 1
                if depth == 0:
                    # A line that closes the block and opens the next arm belongs to that arm
                    rest = text[token.end():].strip()
                    return number if not rest else number - 1
            else:
                depth += 1
    raise Unparsed(f"the block that opens on line {start} does not end")


def read_exclusions(path, root):
    """Stanzas of the exclusion list, each with the source lines that it names resolved."""
    entries = []
    stanza = {}
    origin = None
    key = None

    def close():
        nonlocal stanza, origin, key
        if stanza:
            entries.append(Exclusion(origin, stanza))
        stanza, origin, key = {}, None, None

    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.lstrip().startswith("#"):
                continue
            if not line.strip():
                close()
                continue
            if line[0] in " \t":
                if key is None:
                    raise Unparsed(f"{path}:{number}: continuation line outside an entry")
                stanza[key] += " " + line.strip()
                continue
            key, colon, value = line.partition(":")
            key = key.strip()
            if not colon or key not in ENTRY_KEYS:
                raise Unparsed(f"{path}:{number}: not a field of an exclusion: {line[:80]}")
            if key in stanza:
                raise Unparsed(f"{path}:{number}: second {key} field in one entry")
            if origin is None:
                origin = f"{path}:{number}"
            stanza[key] = value.strip()
    close()

    for entry in entries:
        resolve(entry, root)
    return entries


def resolve(entry, root):
    """Check one entry's fields and find the source lines that it names."""
    fields = entry.fields
    if not entry.reason:
        raise Unparsed(f"{entry.origin}: exclusion without a reason")
    if entry.kind not in CLASSES:
        raise Unparsed(f"{entry.origin}: class must be one of {', '.join(CLASSES)}")
    if entry.rule:
        if entry.rule != "ifndef-synthesis" or set(fields) - {"rule", "class", "reason"}:
            raise Unparsed(f"{entry.origin}: the only rule is ifndef-synthesis, with a class and a reason")
        return
    if not entry.file:
        raise Unparsed(f"{entry.origin}: exclusion without a file")
    if "at" in fields and "lines" in fields:
        raise Unparsed(f"{entry.origin}: give either at or lines, not both")
    if entry.arm and entry.arm not in ARMS:
        raise Unparsed(f"{entry.origin}: arm must be one of {', '.join(ARMS)}")
    if not entry.unreachable:
        if set(fields) - {"file", "class", "reason"}:
            raise Unparsed(f"{entry.origin}: from, span and arm need at or lines")
        return

    paths = sorted(os.path.relpath(name, root) for name in glob.glob(os.path.join(root, entry.file)))
    if not paths:
        raise Unparsed(f"{entry.origin}: stale exclusion, {entry.file} names no source file")
    sources = {}
    for name in paths:
        with open(os.path.join(root, name), encoding="utf-8", errors="replace") as handle:
            sources[name] = handle.read().splitlines()

    # Find the first line, by anchor or by number
    if "at" in fields:
        anchor = fields["at"]
        found = [(name, number) for name in paths
                 for number, text in enumerate(sources[name], 1) if anchor in text]
        if len(found) != 1:
            raise Unparsed(f"{entry.origin}: stale exclusion, the text '{anchor}' occurs "
                           f"{len(found)} times in {entry.file}, not once")
        name, first = found[0]

        # Start at the first line from the anchor on that holds the from text
        if "from" in fields:
            start = first
            first = next((number for number in range(start, len(sources[name]) + 1)
                          if fields["from"] in sources[name][number - 1]), None)
            if first is None:
                raise Unparsed(f"{entry.origin}: stale exclusion, no line from '{anchor}' on "
                               f"holds '{fields['from']}'")
        span = fields.get("span", "1")
        if span == "block":
            last = block_end(sources[name], first)
        elif span.isdigit() and int(span) > 0:
            last = first + int(span) - 1
        else:
            raise Unparsed(f"{entry.origin}: span must be a count of lines or block")
    else:
        if len(paths) != 1:
            raise Unparsed(f"{entry.origin}: lines need a file that names one source file")
        name = paths[0]
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields["lines"])
        if not match or "span" in fields or "from" in fields:
            raise Unparsed(f"{entry.origin}: lines must be N or N-M, without a span or from")
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
    if last > len(sources[name]) or last < first:
        raise Unparsed(f"{entry.origin}: stale exclusion, lines {first}-{last} lie outside {name}")
    entry.lines = {name: set(range(first, last + 1))}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage file")
    parser.add_argument("--exclusions", required=True, help="exclusion list")
    parser.add_argument("--root", default=".", help="folder that the paths of the coverage file start from")
    parser.add_argument("--tests", help="folder of test logs that print COVER lines")
    parser.add_argument("--cover-points", help="bench source whose cover_names function lists the cover points")
    parser.add_argument("--missed", help="file to list every line and branch that no test hit")
    parser.add_argument("--minimum", type=float, default=0.0,
                        help="least line and branch coverage of all units together, in percent")
    args = parser.parse_args()

    # Read the exclusions
    entries = read_exclusions(args.exclusions, args.root)
    status = 0

    def exclusion_of(path, fields):
        number = int(fields.get("l", "0"))
        for entry in entries:
            if entry.rule:
                if number in checker_lines(os.path.join(args.root, path)):
                    return entry
            elif entry.unreachable:
                if number in entry.lines.get(path, ()) and entry.arm in ("", fields.get("o")):
                    return entry
            elif fnmatch.fnmatch(path, entry.file):
                return entry
        return None

    # Join the points of every instance of a source location
    hits = {}
    removed = {}
    for fields, count in read_points(args.coverage):
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue

        # Every point counts the source lines of its span, and branch points count once more
        keys = [("line", path, number) for number in span_lines(fields.get("S", ""), fields.get("l", "0"))]
        if kind == "branch":
            keys.append((kind, path, fields.get("l"), fields.get("n"), fields.get("o")))

        entry = exclusion_of(path, fields)
        if entry is not None:
            entry.matched += 1
            if entry.unreachable and count > 0:
                print(f"error: {entry.origin}: the exclusion takes out {path}:{fields.get('l')} "
                      f"{kind} {fields.get('o', '')}, which the tests hit {count} times")
                status = 1
            for key in keys:
                removed.setdefault(key, entry)
            continue
        for key in keys:
            hits[key] = hits.get(key, 0) + count

    # Credit each entry with the points that no other point still counts
    for key, entry in removed.items():
        if key not in hits:
            entry.taken[key[0]] += 1
    for entry in entries:
        if entry.matched == 0:
            print(f"error: {entry.origin}: stale exclusion, {entry.label()} matches no coverage point")
            status = 1
        elif entry.unreachable and not entry.taken:
            print(f"error: {entry.origin}: the exclusion of {entry.label()} takes out no point "
                  "that other points do not count already")
            status = 1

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
    print("Exclusions, with the line and branch points that each takes out")
    print()
    print(f"{'lines':>6} {'branches':>8}  entry")
    for entry in entries:
        print(f"{entry.taken['line']:>6} {entry.taken['branch']:>8}  {entry.label()} ({entry.kind})")
    print()
    classes = collections.defaultdict(lambda: [0, 0, 0])
    for entry in entries:
        figures = classes[entry.kind]
        figures[0] += 1
        figures[1] += entry.taken["line"]
        figures[2] += entry.taken["branch"]
    print(f"{'class':<15} {'entries':>7} {'lines':>6} {'branches':>8}")
    for kind in CLASSES:
        if kind in classes:
            figures = classes[kind]
            print(f"{kind:<15} {figures[0]:>7} {figures[1]:>6} {figures[2]:>8}")
    print()

    # Fail below the minimum or on a cover point that no test hit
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

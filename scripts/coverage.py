#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, from Verilator coverage data files.

  coverage.py [--min PERCENT] FILE.dat...
"""

import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    values = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            values[name] = value
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--min", type=float, default=0.0)
    parser.add_argument("data", nargs="+")
    arguments = parser.parse_args()

    hits = collections.defaultdict(int)  # (file, kind, line, column, page) -> count
    for path in arguments.data:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                point = fields(match.group(1))
                kind = point.get("t", "")
                name = point.get("f", "")
                if kind not in ("line", "branch") or not name.startswith("rtl/") or "/sim/" in name:
                    continue
                where = (point["f"], kind, point.get("l"), point.get("n"), point.get("o"))
                hits[where] += int(match.group(2))

    totals = collections.defaultdict(lambda: [0, 0])
    for (name, kind, *_), count in hits.items():
        totals[(name, kind)][1] += 1
        totals[(name, kind)][0] += count > 0
    if not totals:
        print("no RTL coverage points found")
        return 1

    print(f"{'file':50} {'line':>14} {'branch':>14}")
    low = False
    for name in sorted({name for name, _ in totals}):
        cells = []
        for kind in ("line", "branch"):
            covered, points = totals.get((name, kind), [0, 0])
            percent = 100.0 * covered / points if points else 100.0
            low |= percent < arguments.min
            cells.append(f"{covered:>5}/{points:<5} {percent:5.1f}%")
        print(f"{name:50} {cells[0]:>14} {cells[1]:>14}")
    for kind in ("line", "branch"):
        covered = sum(value[0] for key, value in totals.items() if key[1] == kind)
        points = sum(value[1] for key, value in totals.items() if key[1] == kind)
        print(f"total {kind}: {covered}/{points} {100.0 * covered / max(points, 1):.1f}%")
    return 1 if low else 0


if __name__ == "__main__":
    sys.exit(main())

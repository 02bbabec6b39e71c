#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, from Verilator coverage data files.

  coverage.py [--min PERCENT] FILE.dat...

A file named *.dat.failed comes from a failed run. Its points are counted as
points of the design, but none of its hits.
"""

import argparse
import collections
import os
import re
import sys
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")
ROOT = Path(__file__).resolve().parent.parent

# Sources left out of the figures, with the reason
EXCLUDED = [
    ("rtl/common/sim/", "simulation models of the platform's memory macros, which the netlist replaces"),
    ("dv/", "testbench tops and checkers"),
    ("formal/", "proof checkers, run in simulation as tests"),
]


def fields(key):
    values = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            values[name] = value
    return values


def source_name(name):
    # A unit reached through rtl/top/top.f is named rtl/top/../unit/..., and is
    # the same file as in the unit's own builds
    name = os.path.normpath(name)
    if os.path.isabs(name) and name.startswith(str(ROOT) + os.sep):
        name = os.path.relpath(name, ROOT)
    return name


def excluded_regions():
    regions = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        lines = path.read_text(errors="replace").splitlines()
        for number, line in enumerate(lines, start=1):
            if "verilator coverage_off" not in line:
                continue
            above = lines[number - 2].strip() if number > 1 else ""
            reason = above[2:].strip() if above.startswith("//") else "no reason given"
            regions.append((f"{path.relative_to(ROOT)}:{number}", reason))
    return regions


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--min", type=float, default=0.0)
    parser.add_argument("data", nargs="+")
    arguments = parser.parse_args()

    hits = collections.defaultdict(int)  # (file, kind, line, column, comment) -> count
    user = collections.defaultdict(int)  # (file, line, comment) -> count
    for path in arguments.data:
        failed = path.endswith(".failed")
        with open(path, errors="replace") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                point = fields(match.group(1))
                kind = point.get("t", "")
                name = source_name(point.get("f", ""))
                if not name.startswith("rtl/") or any(name.startswith(prefix) for prefix, _ in EXCLUDED):
                    continue
                count = 0 if failed else int(match.group(2))
                if kind == "user":
                    user[(name, point.get("l"), point.get("o"))] += count
                if kind not in ("line", "branch"):
                    continue
                hits[(name, kind, point.get("l"), point.get("n"), point.get("o"))] += count

    totals = collections.defaultdict(lambda: [0, 0])
    for (name, kind, *_), count in hits.items():
        totals[(name, kind)][1] += 1
        totals[(name, kind)][0] += count > 0
    if not totals:
        print("no RTL coverage points found")
        return 1

    print("excluded:")
    for prefix, reason in EXCLUDED:
        print(f"  {prefix:48} {reason}")
    for where, reason in excluded_regions():
        print(f"  {where:48} {reason}")
    print()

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

    if user:
        missed = sorted(key for key, count in user.items() if count == 0)
        print(f"cover points: {len(user) - len(missed)}/{len(user)} hit")
        for name, line, comment in missed:
            print(f"  never hit: {name}:{line} {comment}")
    return 1 if low else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, from Verilator coverage data files.

  coverage.py [--target PERCENT] [--fail-under PERCENT] [--results LOG]
              [--builds OBJDIR...] [--uncovered PREFIX] FILE.dat...

A file named *.dat.failed comes from a failed run. Its points are counted as
points of the design, but none of its hits.

The report fails (exit status 2) when a data file cannot be read, holds a line
that is neither its header nor a coverage point, or holds no RTL point, when a
source of the shipped design has no points and is not listed in NO_POINTS, when
a listed source has points, when a waiver's text is not on exactly one line of
its source or its point was hit, when a coverage_off has no reason on the line
above it, or when the passing runs of --results and the data files of passing
runs differ in number, or when the line or the branch total has no points. A
figure under --target is reported as missed. A line or branch figure under
--fail-under fails the report (exit status 1), and the Makefile passes the
target as --fail-under.

Cover properties of testbench tops whose labels begin with c_plan_ are the
test plan's cover points, and are reported apart from the RTL's, each with its
count. The report fails when a testbench source that the data names declares a
c_plan_ label that the data does not hold.

With --builds, the C++ that Verilator wrote for those builds is read, and a
point that none of them gives a counter is left out of the figures and counted
apart, because no run can reach it (Verilator folds a case whose items only
return constants into one expression and drops the items' counters, for
example). A build without generated C++ or without points, or such a point
that a run reports as hit, fails the report.
"""

import argparse
import collections
import os
import re
import sys
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
INSERT = re.compile(
    r'(vlSelf|vlSymsp)->__Vcoverage \+ (\d+), first, (?:true|false), "([^"]*)", (\d+), (\d+), "[^"]*", "v_(\w+)/[^"]*", "([^"]*)"')
INCREMENT = re.compile(r"\+\+\((vlSelf|vlSymsp)->__Vcoverage\[(\d+)\]\)")
CLASS_SUFFIX = re.compile(r"(__\d+)?(__Slow)?\.cpp$")
POINT = re.compile(r"^C '(.*)' (\d+)$")
ROOT = Path(__file__).resolve().parent.parent
DESIGN_LISTS = ["rtl/common/common.f", "rtl/top/top.f"]
KINDS = ("line", "branch")
PLAN_PREFIX = "c_plan_"  # cover points of the verification chapter's list, in testbench tops
PLAN_LABEL = re.compile(r"^\s*(c_plan_\w+)\s*:")

# Sources left out of the figures, with the reason
EXCLUDED = [
    ("rtl/common/sim/", "simulation models of the platform's memory macros, which the netlist replaces"),
    ("dv/", "testbench tops and checkers"),
    ("formal/", "proof checkers, run in simulation as tests"),
]

# Sources of the shipped design that hold no line or branch point, with the reason
NO_POINTS = {
    "rtl/chest/nks_chest_tables_pkg.sv": "generated constant tables",
    "rtl/common/nks_pkg.sv": "parameters, types and functions that no build calls at run time",
    "rtl/common/nks_ref_phase_pkg.sv": "generated constant table",
    "rtl/demapper/nks_demapper_pkg.sv": "parameters, types and a function that no build calls at run time",
    "rtl/fft/nks_fft_twiddle_pkg.sv": "generated constant table",
    "rtl/host/nks_host_pkg.sv": "parameters, types and a function that no build calls at run time",
    "rtl/rx_back/nks_rx_back.sv": "instances and parameters only",
    "rtl/rx_sync/nks_rx_sync_ref_pkg.sv": "generated constant table",
    "rtl/rx_sync/nks_rx_sync_detaper_pkg.sv": "generated constant table",
    "rtl/rx_sync/nks_rx_sync_interp_pkg.sv": "generated constant table",
    "rtl/shaper/nks_preamble_pkg.sv": "generated constant tables",
    "rtl/tonemap/nks_tonemap_pkg.sv": "types and functions for which Verilator makes no points",
    "rtl/top/nks_top_fft_route.sv": "continuous assignments only",
    "rtl/turbo_dec/nks_turbo_dec_pkg.sv": "parameters, types and functions that no build calls at run time",
    "rtl/tx_bits/nks_tx_bits_robo.sv": "an instance and continuous assignments only",
}


# Points left out one by one: source, the exact text of its line, the point's
# type (line, or branch and its side) and the reason
WAIVERS = [
    ("rtl/rx_back/nks_rx_back_fc.sv", "default: state <= IDLE;", "line case",
     "default item of a case that names every state of its enum"),
    ("rtl/rx_back/nks_rx_back_pb.sv", "default: send <= IDLE;", "line case",
     "default item of a case that names every state of its enum"),
    ("rtl/turbo_dec/nks_turbo_dec_ctrl.sv", "default: dec_state <= DEC_IDLE;", "line case",
     "default item of a case that names every state of its enum"),
    ("rtl/tx_bits/nks_tx_bits_out.sv", "gen  <= snapshot_hit ? gen : snapshot;", "branch cond_then",
     "a ROBO copy never starts one row before the previous copy's start, by the model's robo_start_bit "
     "for every used-carrier count from 128 to 1,974, every ROBO mode and PB size"),
]


class ReportError(Exception):
    pass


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


def design_sources():
    # Every .sv file that the whole block's lists name, read through -F and -f
    sources = set()

    def read(path):
        for raw in path.read_text().splitlines():
            entry = raw.split("//", 1)[0].strip()
            if not entry:
                continue
            if entry.startswith(("-F ", "-f ")):
                read((path.parent / entry[3:].strip()).resolve())
            elif entry.endswith(".sv"):
                sources.add(os.path.relpath((path.parent / entry).resolve(), ROOT))

    for name in DESIGN_LISTS:
        read(ROOT / name)
    return {name for name in sources if not any(name.startswith(prefix) for prefix, _ in EXCLUDED)}


def excluded_regions():
    regions = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        lines = path.read_text(errors="replace").splitlines()
        for number, line in enumerate(lines, start=1):
            if "verilator coverage_off" not in line:
                continue
            above = lines[number - 2].strip() if number > 1 else ""
            reason = above[2:].strip() if above.startswith("//") else ""
            if not reason:
                raise ReportError(f"{path.relative_to(ROOT)}:{number}: coverage_off without a reason on the line above")
            regions.append((f"{path.relative_to(ROOT)}:{number}", reason))
    return regions


def waived_lines():
    # Each waiver must name exactly one line of its source
    lines = {}
    for name, text, point, reason in WAIVERS:
        path = ROOT / name
        if not path.exists():
            raise ReportError(f"waiver names a missing source: {name}")
        found = [number for number, line in enumerate(path.read_text().splitlines(), start=1) if line.strip() == text]
        if len(found) != 1:
            raise ReportError(f"waiver text found on {len(found)} lines of {name}, not one: {text}")
        lines[(name, found[0], *point.split())] = reason
    return lines


def read_points(paths):
    hits = collections.defaultdict(int)  # (file, kind, line, column, comment) -> count
    user = collections.defaultdict(int)  # (file, line, comment) -> count
    plan = collections.defaultdict(int)  # cover points of the test plan in testbench tops
    for path in paths:
        failed = path.endswith(".failed")
        rtl_points = 0
        number = 0
        try:
            handle = open(path, errors="replace")
        except OSError as error:
            raise ReportError(f"cannot read {path}: {error.strerror}")
        with handle:
            for number, line in enumerate(handle, start=1):
                line = line.rstrip("\n")
                if number == 1 and line == HEADER:
                    continue
                match = POINT.match(line)
                if not match:
                    raise ReportError(f"{path}:{number}: unparsed line: {line[:80]!r}")
                point = fields(match.group(1))
                kind = point.get("t", "")
                name = source_name(point.get("f", ""))
                if kind not in KINDS + ("user",) or "l" not in point:
                    raise ReportError(f"{path}:{number}: point without a known type or line: {line[:80]!r}")
                if kind == "user" and name.startswith("dv/") and point.get("o", "").startswith(PLAN_PREFIX):
                    plan[(name, point["l"], point["o"])] += 0 if failed else int(match.group(2))
                if not name.startswith("rtl/") or any(name.startswith(prefix) for prefix, _ in EXCLUDED):
                    continue
                rtl_points += 1
                count = 0 if failed else int(match.group(2))
                if kind == "user":
                    user[(name, point["l"], point.get("o", ""))] += count
                else:
                    hits[(name, kind, int(point["l"]), point.get("n", ""), point.get("o", ""))] += count
        if number == 0 or rtl_points == 0:
            raise ReportError(f"{path}: no RTL coverage points")
    return hits, user, plan


def declared_plan(plan):
    # Every c_plan_ label of a testbench source that the data names must be in the data
    found = collections.defaultdict(set)
    for name, _, comment in plan:
        found[name].add(comment)
    for name, comments in sorted(found.items()):
        path = ROOT / name
        if not path.exists():
            raise ReportError(f"cover points name a missing source: {name}")
        for line in path.read_text(errors="replace").splitlines():
            match = PLAN_LABEL.match(line)
            if match and match.group(1) not in comments:
                raise ReportError(f"{name}: cover point {match.group(1)} has no count in the data")


def check_results(log, paths):
    # Every passing run must have left its data file, and no other file may be counted
    try:
        text = Path(log).read_text(errors="replace")
    except OSError as error:
        raise ReportError(f"cannot read {log}: {error.strerror}")
    passed = sum(1 for line in text.splitlines() if line.startswith("PASS "))
    counted = sum(1 for path in paths if not path.endswith(".failed"))
    if passed != counted:
        raise ReportError(f"{passed} passing runs in {log} but {counted} data files of passing runs")
    return passed


def counted_points(folders):
    # Points of the RTL that some build increments, as (file, kind, line, column, comment)
    counted = set()
    for folder in folders:
        sources = sorted(Path(folder).glob("V*.cpp"))
        if not sources:
            raise ReportError(f"no generated C++ in {folder}")
        inserts = collections.defaultdict(list)  # (array, index) -> points
        increments = set()
        for source in sources:
            owner = CLASS_SUFFIX.sub("", source.name)
            for line in source.read_text(errors="replace").splitlines():
                if "__Vcoverage" not in line:
                    continue
                match = INSERT.search(line)
                if match:
                    array, index, name, number, column, kind, comment = match.groups()
                    where = owner if array == "vlSelf" else ""
                    point = (source_name(name), kind, int(number), column, comment)
                    inserts[(where, int(index))].append(point)
                    continue
                for array, index in INCREMENT.findall(line):
                    increments.add((owner if array == "vlSelf" else "", int(index)))
        if not inserts:
            raise ReportError(f"no coverage points in the C++ of {folder}")
        for counter, points in inserts.items():
            if counter in increments:
                counted.update(points)
    return counted


def percent(covered, points):
    return 100.0 * covered / points if points else 100.0


def report(arguments):
    if arguments.results:
        passed = check_results(arguments.results, arguments.data)
        print(f"data files: {len(arguments.data)}, of them {passed} from passing runs")
    hits, user, plan = read_points(arguments.data)
    regions = excluded_regions()
    waived = waived_lines()
    for key in [key for key in hits if (key[0], key[2], key[1], key[4]) in waived]:
        if hits[key]:
            raise ReportError(f"{key[0]}:{key[2]} is waived but was hit")
        del hits[key]
    uncounted = collections.Counter()
    if arguments.builds:
        counted = counted_points(arguments.builds)
        for key in [key for key in hits if key not in counted]:
            if hits[key]:
                raise ReportError(f"{key[0]}:{key[2]} {key[1]} {key[4]} was hit but no build counts it")
            uncounted[key[0]] += 1
            del hits[key]

    totals = collections.defaultdict(lambda: [0, 0])
    for (name, kind, *_), count in hits.items():
        totals[(name, kind)][1] += 1
        totals[(name, kind)][0] += count > 0
    files = sorted({name for name, _ in totals})

    design = design_sources()
    missing = sorted(name for name in design if name not in files and name not in NO_POINTS)
    gained = sorted(name for name in NO_POINTS if name in files)
    for name in missing:
        print(f"error: {name} is a source of the design and has no coverage points in these runs")
    for name in gained:
        print(f"error: {name} is listed as having no coverage points but has some")

    print("excluded:")
    for prefix, reason in EXCLUDED:
        print(f"  {prefix:48} {reason}")
    for where, reason in regions:
        print(f"  {where:48} {reason}")
    for name, reason in sorted(NO_POINTS.items()):
        print(f"  {name:48} no points: {reason}")
    for (name, line, kind, comment), reason in sorted(waived.items()):
        print(f"  {name + ':' + str(line):48} {kind} {comment}: {reason}")
    for name, count in sorted(uncounted.items()):
        print(f"  {name:48} {count} points that Verilator gave no counter")
    print()

    print(f"{'file':50} {'line':>14} {'branch':>14}")
    for name in files:
        cells = []
        for kind in KINDS:
            covered, points = totals.get((name, kind), [0, 0])
            cells.append(f"{covered:>5}/{points:<5} {percent(covered, points):5.1f}%")
        print(f"{name:50} {cells[0]:>14} {cells[1]:>14}")

    below = False
    absent = False
    for kind in KINDS:
        covered = sum(value[0] for key, value in totals.items() if key[1] == kind)
        points = sum(value[1] for key, value in totals.items() if key[1] == kind)
        # A kind without points has no figure, and fails the report
        if points == 0:
            absent = True
            print(f"error: total {kind}: no points, so no figure (target {arguments.target:g}%)")
            continue
        share = percent(covered, points)
        verdict = "met" if share >= arguments.target else "missed"
        below |= arguments.fail_under is not None and share < arguments.fail_under
        print(f"total {kind}: {covered}/{points} {share:.1f}% (target {arguments.target:g}%, {verdict})")

    missed = sorted(key for key, count in user.items() if count == 0)
    print(f"cover points: {len(user) - len(missed)}/{len(user)} hit")
    for name, line, comment in missed:
        print(f"  never hit: {name}:{line} {comment}")

    declared_plan(plan)
    missed = sorted(key for key, count in plan.items() if count == 0)
    print(f"test plan cover points: {len(plan) - len(missed)}/{len(plan)} hit")
    for name in sorted({key[0] for key in plan}):
        points = sorted((key for key in plan if key[0] == name), key=lambda key: int(key[1]))
        covered = sum(1 for key in points if plan[key] > 0)
        print(f"  {name}: {covered}/{len(points)} hit")
        for key in points:
            print(f"    {key[2]:48} {plan[key]:>10}")
    for name, line, comment in missed:
        print(f"  never hit: {name}:{line} {comment}")

    if arguments.uncovered:
        print(f"uncovered points under {arguments.uncovered}:")
        for (name, kind, line, column, comment), count in sorted(hits.items()):
            if count == 0 and name.startswith(arguments.uncovered):
                print(f"  {name}:{line} {kind} {comment}")

    if not files or missing or gained or absent:
        return 2
    return 1 if below else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--target", type=float, default=90.0, help="figure reported as met or missed")
    parser.add_argument("--fail-under", type=float, help="figure under which the report fails")
    parser.add_argument("--results", help="result lines of the runs, to count the passing ones")
    parser.add_argument("--builds", nargs="+", metavar="OBJDIR", help="Verilator output folders of the builds")
    parser.add_argument("--uncovered", metavar="PREFIX", help="list the uncovered points of these sources")
    parser.add_argument("data", nargs="*")
    arguments = parser.parse_args()
    if not arguments.data:
        print("error: no coverage data files")
        return 2
    try:
        return report(arguments)
    except ReportError as error:
        print(f"error: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Deliberate test bugs: draws one-line RTL faults and runs each against its test.

  mutants.py draw --count 30 --seed N [--under rtl/x]   adds rows to the table (lines drawn with shuf)
  mutants.py run [--ids 1,2] [--jobs N] applies each row to a copy of the tree and runs its tests
  mutants.py equiv [--ids 1,2]          runs the proofs of formal/mutants for the rows that name one

A test in the tests column is NAME for every run of the test (make test-NAME)
or NAME.K for its Kth run alone (make run-NAME.K).
"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "tests", "waiver"]
TABLE_HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that make mutants applies to a copy\n"
    "# of the tree, never to the product files, before running the listed tests on that copy.\n"
    "# A row is removed only if it no longer builds or its line is gone. Later draws add rows.\n"
)
RUN_TIMEOUT = 1800

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|valid|ready|state|count|ptr|full|empty|last|start|done|busy|"
    r"\ben\b|_en\b|wen|ren|fire|load|stall|rst_n"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|package\b|endpackage|import\b|parameter\b|localparam\b|input\b|"
    r"output\b|inout\b|logic\b|wire\b|reg\b|typedef\b|function\b|endfunction|task\b|endtask|"
    r"genvar\b|begin\b|end\b|endcase|default:\s*;|\)|\.\w+\s*\(|a_\w+\s*:|assert\b|assume\b|cover\b|"
    r"\$(error|fatal|warning|info)|for\s*\(genvar)"
)


# -----------------------------------------------------------------------------
# OPERATORS
# -----------------------------------------------------------------------------
def op_invert_condition(text):
    match = re.search(r"\b(if|while)\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match or match.group(1) != "if":
        return None
    start, end = match.span(2)
    return text[:start] + "!(" + match.group(2) + ")" + text[end:]


def op_swap_logic(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def op_off_by_one(text):
    # A decimal constant, sized or not, outside a width prefix such as [3:0]
    for match in re.finditer(r"(\d+'[sS]?[dD])(\d+)|(?<![\w'\[:])(\d+)(?![\w':\]])", text):
        if match.group(2) is not None:
            value = int(match.group(2))
            return text[: match.start(2)] + str(value + 1) + text[match.end(2):]
        value = int(match.group(3))
        return text[: match.start(3)] + str(value + 1) + text[match.end(3):]
    match = re.search(r"1'b([01])", text)
    if match:
        return text[: match.start(1)] + ("0" if match.group(1) == "1" else "1") + text[match.end(1):]
    return None


def op_compare(text):
    swaps = [("==", "!="), ("!=", "=="), (">=", ">"), ("< ", "<= ")]
    for old, new in swaps:
        index = text.find(old)
        if index < 0:
            continue
        if old == "< " and re.match(r"\s*[\w\[\]\.:+-]+\s*$", text[:index]):
            continue
        return text[:index] + new + text[index + len(old):]
    match = re.search(r"[^<>=!]>\s", text)
    if match and "->" not in text and "=>" not in text:
        index = match.start() + 1
        return text[:index] + ">=" + text[index + 1:]
    return None


def op_drop_reset(text, context):
    if not re.match(r"^\s*[\w\[\]\.]+\s*<=\s*[^;]+;\s*$", text):
        return None
    for previous in reversed(context[-12:]):
        if re.search(r"end\s+else", previous):
            return None
        if re.search(r"if\s*\(\s*!\s*rst_n", previous):
            return re.sub(r"\S.*$", "// " + text.strip(), text)
    return None


def op_swap_mux(text):
    # Operands are found at the nesting depth of the first top-level '?'
    question = None
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "?" and question is None:
            question, level = index, depth
        elif char == ":" and ":" in text[index - 1: index + 2: 2]:
            continue  # package scope, as in nks_pkg::NAME
        elif char == ":" and question is not None and depth == level:
            colon = index
            break
    else:
        return None
    depth = level
    for end in range(colon + 1, len(text)):
        char = text[end]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < level:
                break
        elif char in ";," and depth == level:
            break
    else:
        return None
    first, second = text[question + 1: colon].strip(), text[colon + 1: end].strip()
    if not first or not second or first == second:
        return None
    return text[:question] + "? " + second + " : " + first + text[end:]


def op_swap_arith(text):
    match = re.search(r"(?<=[\w\)\]]) ([+-]) (?=[\w\(])", text)
    if not match:
        return None
    new = "-" if match.group(1) == "+" else "+"
    return text[: match.start(1)] + new + text[match.end(1):]


OPERATORS = {
    "invert-condition": lambda text, context: op_invert_condition(text),
    "swap-and-or": lambda text, context: op_swap_logic(text),
    "off-by-one": lambda text, context: op_off_by_one(text),
    "comparison": lambda text, context: op_compare(text),
    "drop-reset": op_drop_reset,
    "swap-mux": lambda text, context: op_swap_mux(text),
    "swap-add-sub": lambda text, context: op_swap_arith(text),
}


# -----------------------------------------------------------------------------
# TABLE
# -----------------------------------------------------------------------------
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        rows.append(row)
    return rows


def write_table(rows):
    with TABLE.open("w") as handle:
        handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar="\\", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in COLUMNS})


def list_tests():
    # A test with a known failing run would count every mutant as killed, so none is offered
    known = set()
    known_file = ROOT / "dv" / "known_failing.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            run = line.split()[0] if line.strip() else ""
            if run and not run.startswith("mutant-"):
                known.add(run.rpartition(".")[0] or run)
    output = subprocess.run(["make", "-s", "--no-print-directory", "list-tests"], cwd=ROOT,
                            check=True, capture_output=True, text=True).stdout
    tests = []
    for line in output.splitlines():
        name, top, files = line.split("|")
        if name not in known:
            tests.append((name, top, files.split()))
    return tests


# The top's own modules run first in a unit bench: the arbiter and router in
# the shared-FFT bench, the frame-in-flight and sound-region modules in the
# host bench and the first also in its own, and the TX status module in its
# own. Then they run in the whole block, whose runs named here drive the TX
# status records, the commit hold while a frame is received and the sound
# symbols of the tone-map estimator.
TOP_MODULE_TESTS = {
    "nks_top_fft_arb": ["top_fft", "top_tx.1"],
    "nks_top_fft_route": ["top_fft", "top_tx.1"],
    "nks_top_rx_flight": ["host_flight", "top_rx_flight", "top_errors_commit_in_flight.1"],
    "nks_top_tx_status": ["top_tx_status", "top_tx.1", "top_access_regions.1"],
    "nks_top_sound_region": ["host_tme", "top_tonemap.1"],
}


def tests_for(path, tests):
    module = Path(path).stem
    if module in TOP_MODULE_TESTS:
        return TOP_MODULE_TESTS[module]
    unit_list = f"rtl/{Path(path).parent.name}/{Path(path).parent.name}.f"
    by_top = [name for name, top, _ in tests if top == module]
    if by_top:
        return by_top[:3]
    if Path(path).parent.name != "common":
        by_list = [name for name, _, files in tests if unit_list in files]
        return by_list[:3]
    stem = module.replace("nks_", "").split("_")
    return [name for name, _, _ in tests if any(part and name.startswith(part) for part in stem)][:3]


# -----------------------------------------------------------------------------
# DRAW
# -----------------------------------------------------------------------------
def candidate_lines(taken, under):
    candidates = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT).as_posix()
        if under and not any(relative.startswith(prefix) for prefix in under):
            continue
        if path.name == "nks_pkg.sv" or "/sim/" in relative or relative.startswith("rtl/lint/"):
            continue
        text = path.read_text()
        if "generated by" in text[:400].lower():
            continue
        in_assertions = False
        elaboration_only = False  # code kept out of coverage runs only at elaboration
        for number, line in enumerate(text.splitlines(), start=1):
            if "ASSERTIONS" in line:
                in_assertions = True
            if "verilator coverage_off" in line:
                elaboration_only = True
            if "verilator coverage_on" in line:
                elaboration_only = False
            if in_assertions or elaboration_only or not line.strip() or SKIP_LINE.match(line):
                continue
            if (relative, number) in taken or "rst_n" in line:
                continue
            if not re.search(r"<=|=|\bif\b|\?", line):
                continue
            in_reset = op_drop_reset(line, text.splitlines()[: number - 1]) is not None
            kind = "control" if in_reset or CONTROL_WORDS.search(line) else "data"
            candidates.append(f"{relative}:{number}:{kind}")
    return candidates


def shuf(lines, seed):
    source = WORK / f"shuf-source-{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            check=True, capture_output=True, text=True)
    return result.stdout.split()


def draw(count, seed, under):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    tests = list_tests()
    chooser = random.Random(seed)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    wanted = {"control": (count + 1) // 2, "data": count // 2}
    added = []
    for entry in shuf(candidate_lines(taken, under), seed):
        relative, number, kind = entry.rsplit(":", 2)
        number = int(number)
        if wanted[kind] == 0:
            continue
        lines = (ROOT / relative).read_text().splitlines()
        text = lines[number - 1]
        names = list(OPERATORS)
        chooser.shuffle(names)
        for name in names:
            new = OPERATORS[name](text, lines[: number - 1])
            if new is not None and new != text:
                break
        else:
            continue
        added.append({
            "id": str(next_id), "file": relative, "line": str(number), "kind": kind, "operator": name,
            "old": text.strip(), "new": new.strip(), "tests": " ".join(tests_for(relative, tests)),
            "waiver": "",
        })
        next_id += 1
        wanted[kind] -= 1
        if not any(wanted.values()):
            break
    write_table(rows + added)
    for row in added:
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['operator']}\t{row['tests'] or 'NO TEST'}")
    print(f"added {len(added)} rows to {TABLE.relative_to(ROOT)} (seed {seed})")
    return 0 if len(added) == count else 1


# -----------------------------------------------------------------------------
# RUN
# -----------------------------------------------------------------------------
def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, check=True,
                           capture_output=True, text=True).stdout.split("\n")
    for name in filter(None, files):
        source = ROOT / name
        if source.is_file():
            (target / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target / name)
    # The model library does not depend on the RTL, so a built one is reused
    if (ROOT / "build" / "model").is_dir():
        shutil.copytree(ROOT / "build" / "model", target / "build" / "model")


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if number - 1 < len(lines) and lines[number - 1].strip() == row["old"]:
        index = number - 1
    elif len(matches) == 1:
        index = matches[0]
    else:
        return "line gone"
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"].replace("\\t", "\t") + "\n"
    path.write_text("".join(lines))
    return None


def run_one(row):
    tree = WORK / f"m{row['id']}"
    copy_tree(tree)
    problem = apply(row, tree)
    if problem:
        return row, problem, ""
    if not row["tests"]:
        return row, "no test", ""
    for test in row["tests"].split():
        target = f"run-{test}" if "." in test else f"test-{test}"
        try:
            result = subprocess.run(["make", "--no-print-directory", target], cwd=tree,
                                    capture_output=True, text=True, timeout=RUN_TIMEOUT,
                                    env=dict(os.environ, STOP_AT_FAIL="1"))
        except subprocess.TimeoutExpired:
            return row, "time-out", test
        lines = [line for line in result.stdout.splitlines() if re.match(r"(PASS|FAIL) ", line)]
        if any("build failed" in line for line in lines) or not lines:
            return row, "build error", test
        # A wall-clock time-out is not a kill; the testbench's cycle watchdog is
        if any("wall-clock time-out" in line for line in lines):
            return row, "time-out", test
        if any(line.startswith("FAIL ") for line in lines):
            return row, "killed", test
    return row, "survived", row["tests"]


def run(ids, jobs):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        print(f"no rows in {TABLE.relative_to(ROOT)}")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    counts = {}
    unmet = 0
    # A survivor still waiting for its new test is listed like a known failing test
    known = {}
    known_file = ROOT / "dv" / "known_failing.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.startswith("mutant-"):
                name, _, reason = line.partition(" ")
                known[name[len("mutant-"):]] = reason.strip()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome, test in pool.map(run_one, rows):
            counts[outcome] = counts.get(outcome, 0) + 1
            waived = outcome == "survived" and row.get("waiver")
            listed = outcome == "survived" and row["id"] in known
            if outcome != "killed" and not waived and not listed:
                unmet += 1
            note = f" (waived: {row['waiver']})" if waived else ""
            if waived and row["waiver"].startswith(("equivalent", "proved")):
                note = f" ({row['waiver']})"
            if listed:
                note = f" (known survivor: {known[row['id']]})"
            elif outcome == "killed" and row["id"] in known:
                note = " (listed as a known survivor but killed)"
            print(f"{outcome.upper():12} {row['id']:>3} {row['file']}:{row['line']} {row['operator']} "
                  f"[{test}]{note}")
            if outcome == "killed":
                shutil.rmtree(WORK / f"m{row['id']}", ignore_errors=True)
    print(", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    return 1 if unmet else 0


# -----------------------------------------------------------------------------
# EQUIVALENCE
# -----------------------------------------------------------------------------
# A survivor whose waiver column begins "equivalent" is proved equal to the
# product with formal/mutants/m<id>.eqy (the equivalence checker) or
# formal/mutants/m<id>.sby (a miter of both copies, by k-induction). The job
# reads the product file from gold/ and the mutated copy from gate/, plus the
# packages it names, which are copied beside it. For a miter the module of the
# mutated copy is renamed with the suffix _mutant, so both copies elaborate
# side by side. A reason that begins "proved" names a property of the product
# alone, which some rows prove with a job here and others in make formal.
def equiv_job(row):
    for suffix in (".eqy", ".sby"):
        job = ROOT / "formal" / "mutants" / f"m{row['id']}{suffix}"
        if job.exists():
            return job
    return None


def equiv(ids):
    # A row whose reason begins "proved" may also have a job here, which then
    # reads only the product copy
    rows = [row for row in read_table() if row.get("waiver", "").startswith("equivalent") or
            (row.get("waiver", "").startswith("proved") and equiv_job(row) is not None)]
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    status = 0
    for row in rows:
        job = equiv_job(row)
        work = WORK / "equiv" / f"m{row['id']}"
        if job is None:
            print(f"FAIL mutant {row['id']}: formal/mutants/m{row['id']}.eqy or .sby is missing")
            status = 1
            continue
        shutil.rmtree(work, ignore_errors=True)
        for side in ("gold", "gate"):
            (work / side).mkdir(parents=True)
            shutil.copy2(ROOT / row["file"], work / side / Path(row["file"]).name)
        for name in re.findall(r"(\S+_pkg\.sv)", job.read_text()):
            name = Path(name).name
            source = next(iter(sorted((ROOT / "rtl").rglob(name))), None)
            if source is None:
                print(f"FAIL mutant {row['id']}: package {name} not found")
                status = 1
                break
            shutil.copy2(source, work / name)
        else:
            gate = work / "gate" / Path(row["file"]).name
            lines = gate.read_text().splitlines(keepends=True)
            index = int(row["line"]) - 1
            if lines[index].strip() != row["old"]:
                print(f"FAIL mutant {row['id']}: line gone")
                status = 1
                continue
            indent = re.match(r"\s*", lines[index]).group(0)
            lines[index] = indent + row["new"] + "\n"
            text = "".join(lines)
            if job.suffix == ".sby":
                module = Path(row["file"]).stem
                text, renamed = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", text, count=1,
                                        flags=re.MULTILINE)
                if not renamed:
                    print(f"FAIL mutant {row['id']}: module {module} not found")
                    status = 1
                    continue
            gate.write_text(text)
            shutil.copy2(job, work / job.name)
            command = ["eqy", "-f", job.name] if job.suffix == ".eqy" else ["sby", "-f", job.name]
            result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                    env=dict(os.environ, TMPDIR="/tmp"))
            (work / "proof.log").write_text(result.stdout + result.stderr)
            proved = result.returncode == 0 and "DONE (PASS" in result.stdout
            kind = "equivalence" if row["waiver"].startswith("equivalent") else "proof"
            print(f"{'PASS' if proved else 'FAIL'} mutant {row['id']} {kind}, see {work.relative_to(ROOT)}/proof.log")
            status |= 0 if proved else 1
    if not rows:
        print("no mutant is marked equivalent")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--under", action="append", default=[], help="draw only from these paths")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    equiv_parser = commands.add_parser("equiv")
    equiv_parser.add_argument("--ids", default="")
    arguments = parser.parse_args()
    if arguments.command == "equiv":
        return equiv({value for value in arguments.ids.split(",") if value})
    if arguments.command == "draw":
        return draw(arguments.count, arguments.seed, arguments.under)
    return run({value for value in arguments.ids.split(",") if value}, arguments.jobs)


if __name__ == "__main__":
    sys.exit(main())

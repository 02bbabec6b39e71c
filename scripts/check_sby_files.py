#!/usr/bin/env python3
"""Checks that the [files] section of a proof holds every source its script reads.

  check_sby_files.py JOB.sby...

The proof tool copies [files] flat into its work folder, so a name in [script],
and every entry of a .f list read there with -F, must be in [files] under that
name, and the entry must be the same file as the list names.
"""

import re
import sys
from pathlib import Path

SOURCE = re.compile(r"\S+\.(?:sv|svh|v|f)$")


def sections(path):
    found = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            current = found.setdefault(header.group(1), [])
        elif current is not None and line.strip() and not line.lstrip().startswith("#"):
            current.append(line.strip())
    return found


def list_entries(path, problems):
    entries = []
    for line in path.read_text().splitlines():
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0] in ("-F", "-f") or words[0].startswith("+"):
            problems.append(f"{path}: '{line.strip()}' is not a plain file, which a proof cannot read")
            continue
        entries.append((path.parent / words[0]).resolve())
    return entries


def check(job):
    problems = []
    found = sections(job)
    files = {}
    for entry in found.get("files", []):
        # An entry may be "NAME PATH" to give the copy another name
        words = entry.split()
        source = (job.parent / words[-1]).resolve()
        name = words[0] if len(words) > 1 else source.name
        if not source.is_file():
            problems.append(f"{job}: [files] entry {entry} does not exist")
        files[name] = source
    for line in found.get("script", []):
        words = line.split(":", 1)[1].split() if re.match(r"^\w+:", line) else line.split()
        for index, word in enumerate(words):
            if not SOURCE.match(word) or word.startswith("-"):
                continue
            if word not in files:
                problems.append(f"{job}: [script] reads {word}, which [files] lacks")
                continue
            if index > 0 and words[index - 1] == "-F" and word.endswith(".f"):
                for source in list_entries(files[word], problems):
                    if source.name not in files:
                        problems.append(f"{job}: {word} names {source.name}, which [files] lacks")
                    elif files[source.name] != source:
                        problems.append(f"{job}: {word} names {source}, but [files] gives {files[source.name]}")
    return problems


def main():
    problems = []
    for name in sys.argv[1:]:
        problems += check(Path(name))
    for problem in dict.fromkeys(problems):
        print(problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

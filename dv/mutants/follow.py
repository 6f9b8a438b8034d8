#!/usr/bin/env python3
"""Move the line numbers of mutants.tsv along with edits made since a revision.

A row keeps its fault. Only its line number follows the unchanged line through
the diff, and a row whose line was edited or removed is left for run.py to
report as gone.
"""
import argparse
import difflib
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def line_map(revision, file):
    old = subprocess.run(["git", "show", f"{revision}:{file}"], cwd=ROOT, capture_output=True, text=True,
                         check=True).stdout.splitlines()
    new = (ROOT / file).read_text().splitlines()
    mapping = {}
    for tag, old_start, old_end, new_start, _ in difflib.SequenceMatcher(None, old, new,
                                                                         autojunk=False).get_opcodes():
        if tag == "equal":
            for offset in range(old_end - old_start):
                mapping[old_start + offset + 1] = new_start + offset + 1
    return mapping


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--since", required=True, help="revision whose line numbers the table holds")
    arguments = parser.parse_args()

    lines = TABLE.read_text().splitlines(keepends=True)
    maps = {}
    moved = 0
    for index, line in enumerate(lines[2:], 2):
        fields = line.rstrip("\n").split("\t")
        file, number = fields[2], int(fields[3])
        if file not in maps:
            maps[file] = line_map(arguments.since, file)
        target = maps[file].get(number)
        if target is not None and target != number:
            fields[3] = str(target)
            lines[index] = "\t".join(fields) + "\n"
            moved += 1
    TABLE.write_text("".join(lines))
    print(f"{moved} rows moved")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

A mutant counts as killed only when its test fails in simulation (a check,
an assertion or the testbench's cycle watchdog). A copy that does not build,
a line that is gone and a wall-clock time-out are reported, never counted as
kills. The exit status is non-zero when any mutant run here is not killed.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WAIVED = HERE / "waived.tsv"


def rows(units, ids):
    for line in (HERE / "mutants.tsv").read_text().splitlines()[2:]:
        fields = line.split("\t")
        if len(fields) == 8 and (not units or fields[1] in units) and (not ids or fields[0] in ids):
            yield dict(zip(["id", "unit", "file", "line", "kind", "old", "new", "test"], fields))


def run(row, build, wall_limit):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in ("rtl", "dv", "pytest.ini"):
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy(source, copy / name)

    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line moved by later edits is still the same fault when its text is unique in the file
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    top, design = ("khb_cluster_top", "rtl/khb_cluster.f") if row["unit"] == "cluster" else ("khb_top", "rtl/khb.f")
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module",
                           top, "-f", design], cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return "does not build"

    environment = dict(os.environ, KHB_BUILD_DIR=str(copy / "build"), KHB_JOBS="1")
    try:
        test = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
                              cwd=copy, capture_output=True, text=True, timeout=wall_limit, env=environment)
    except subprocess.TimeoutExpired:
        return "wall-clock time-out"
    (copy / "pytest.log").write_text(test.stdout + test.stderr)
    if "build of" in test.stdout and "failed" in test.stdout:
        return "does not build"
    # A unit bench builds in its fixture, so a build that fails shows as a pytest error, never as a
    # failed test. Only the closing line's counts decide.
    summary = test.stdout.strip().splitlines()[-1] if test.stdout.strip() else ""
    failures = re.search(r"(\d+) failed", summary)
    errors = re.search(r"(\d+) errors?\b", summary)
    if errors:
        return "does not build or errored"
    if test.returncode == 1 and failures:
        return "killed"
    if test.returncode == 0:
        return "survived"
    return f"undecided (pytest exit {test.returncode})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run, all when empty")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids, all when empty")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--wall-limit", type=int, default=1800)
    arguments = parser.parse_args()

    units = [unit for unit in arguments.units.split(",") if unit]
    ids = [name for name in arguments.ids.split(",") if name]
    # rows whose test builds the whole hit buffer take longest, so they start first
    selected = sorted(rows(units, ids), key=lambda row: 0 if row["test"].startswith("dv/tests/") else 1)
    waived = {line.split("\t")[0] for line in WAIVED.read_text().splitlines()[1:]} if WAIVED.exists() else set()
    build = Path(os.environ.get("KHB_BUILD_DIR", ROOT / "build")) / "mutants"
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        verdicts = list(pool.map(lambda row: run(row, build, arguments.wall_limit), selected))

    failed = 0
    for row, verdict in zip(selected, verdicts):
        note = " (waived)" if verdict != "killed" and row["id"] in waived else ""
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{verdict}{note}")
        failed += verdict != "killed" and not note
    print(f"mutants: {sum(v == 'killed' for v in verdicts)} killed of {len(selected)}, {failed} not killed")
    return 1 if failed or not selected else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

FORMAL_DIR = Path(__file__).resolve().parent
LONG_TASKS = ["entry_scrub", "entry_release", "queue_upset", "entry_owner", "entry_scrub_cycle", "entry_cycle",
              "cluster_record_once", "entry_ghost_shape"]


def read_options(sby_file):
    # sby files are ini-like, except that the script and files sections are raw lines
    options = {}
    engine = ""
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
        elif section == "options" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines" and line and not engine:
            engine = line
    return options, engine


def describe(options, engine):
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded (pdr)"
    if mode == "prove":
        return f"unbounded (k-induction, length {depth})"
    if mode == "cover":
        return f"cover within depth {depth}"
    return f"bounded to depth {depth}"


def run_task(name, build_dir):
    sby_file = FORMAL_DIR / f"{name}.sby"
    work_dir = build_dir / name
    options, engine = read_options(sby_file)
    # sby stops the engines at its own timeout, and this one catches a hang after that
    timeout = int(options.get("timeout", "600")) + 120
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp")
    # own process group, so that a time-out also stops the solvers that sby started
    process = subprocess.Popen(
        ["sby", "-f", "-d", str(work_dir), sby_file.name],
        cwd=FORMAL_DIR,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
        status_file = work_dir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        if process.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        status = "TIMEOUT"
    (build_dir / f"{name}.log").write_text(output)
    elapsed = time.monotonic() - start
    return name, status, describe(options, engine), engine, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("tasks", nargs="*")
    args = parser.parse_args()

    names = args.tasks or sorted(path.stem for path in FORMAL_DIR.glob("*.sby"))
    # longest tasks first, so that the pool ends together
    names.sort(key=lambda name: LONG_TASKS.index(name) if name in LONG_TASKS else len(LONG_TASKS))
    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda name: run_task(name, build_dir), names))

    failed = False
    for name, status, depth, engine, elapsed in results:
        print(f"{name:24} {status:8} {depth:34} {engine:14} {elapsed:6.0f} s")
        failed |= status != "PASS"
    if failed:
        print(f"formal: failed, logs in {build_dir}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

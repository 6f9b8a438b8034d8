#!/usr/bin/env python3
import argparse
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
GATE = Path(__file__).resolve().parent
TOP = "khb_cluster_top"

CELL_MODELS = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
]
MACRO_MODELS = ["rtl/common/fakeregfile_128x64.sv"]

# parameters of each build, as the testbench reads them
VARIANTS = {
    "default": {"KHB_TRIPLICATE": "1"},
    "lite": {"KHB_TRIPLICATE": "0"},
}

CASES = [
    ("cluster_gate_reset", "reset_from_x"),
    ("cluster_gate_traffic", "traffic_from_x"),
]

# test modules plugged in with --test are looked up here as well
CLUSTER = ROOT / "dv" / "cluster"
for path in (GATE, CLUSTER / "tests", CLUSTER / "tb", CLUSTER / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# an initial block or a declaration with a value would hide the start from X
INITIAL_VALUE = re.compile(r"^\s*(initial\b|(reg|logic)\b[^;]*=)", re.MULTILINE)


def fail(message):
    print(f"gate cluster: {message}")
    sys.exit(1)


def sources(netlist, cell_dir):
    files = [netlist] + [ROOT / name for name in MACRO_MODELS] + [cell_dir / name for name in CELL_MODELS]
    for path in files:
        if not path.is_file():
            fail(f"missing {path}")
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(errors="replace"), flags=re.DOTALL)
        found = INITIAL_VALUE.search(text)
        if found:
            fail(f"{path.name} gives a register an initial value: {found.group(0).strip()}")
    return files


def plugged_case(text):
    module, _, testcase = text.partition(":")
    if not module or not testcase:
        raise argparse.ArgumentTypeError(f"expected module:test, got {text}")
    return module, testcase


def verdict(results, testcase):
    if not results.exists():
        return f"no results from {testcase} (crash or time-out)"
    cases = [case for case in ElementTree.parse(results).iter("testcase") if case.get("name") == testcase]
    if len(cases) != 1:
        return f"{len(cases)} results for {testcase}"
    if any(cases[0].find(tag) is not None for tag in ("failure", "error", "skipped")):
        return f"{testcase} failed"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", choices=sorted(VARIANTS), default="default")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cell-models", type=Path, required=True)
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--test", type=plugged_case, action="append", default=[],
                        help="further cocotb test as module:test, run after the built-in cases")
    parser.add_argument("--case", action="append", help="run only these cases")
    arguments = parser.parse_args()

    cases = CASES + [case for case in arguments.test if case not in CASES]
    if arguments.case:
        unknown = set(arguments.case) - {testcase for _, testcase in cases}
        if unknown:
            fail(f"no case named {', '.join(sorted(unknown))}")
        cases = [case for case in cases if case[1] in arguments.case]

    build_dir = arguments.build_dir.resolve()
    files = sources(arguments.netlist.resolve(), arguments.cell_models.resolve())

    # build
    started = time.monotonic()
    runner = get_runner("icarus")
    try:
        runner.build(
            sources=files,
            hdl_toplevel=TOP,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=build_dir / "build.log",
        )
    except BaseException as error:
        fail(f"netlist build failed: {error!r}, see {build_dir / 'build.log'}")
    print(f"gate cluster: {arguments.variant} netlist built in {time.monotonic() - started:.0f} s")

    # cases
    failures = []
    for module, testcase in cases:
        run_dir = build_dir / testcase
        run_dir.mkdir(parents=True, exist_ok=True)
        results = run_dir / "results.xml"
        results.unlink(missing_ok=True)
        started = time.monotonic()
        try:
            runner.test(
                test_module=module,
                test_filter=rf"\.{re.escape(testcase)}$",
                hdl_toplevel=TOP,
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=run_dir,
                results_xml=str(results),
                extra_env={**VARIANTS[arguments.variant], "KHB_SEED": "1", "KHB_NETLIST": "1"},
                log_file=run_dir / "sim.log",
            )
        except BaseException:
            pass
        message = verdict(results, testcase)
        state = "passed" if message is None else "FAILED"
        print(f"gate cluster: {arguments.variant} {testcase} {state} in {time.monotonic() - started:.0f} s, "
              f"log {run_dir / 'sim.log'}")
        if message is not None:
            failures.append(message)

    if failures:
        fail("; ".join(failures))
    print(f"gate cluster: every case passed on the {arguments.variant} netlist")


if __name__ == "__main__":
    main()

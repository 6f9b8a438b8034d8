#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
GATE = Path(__file__).resolve().parent
TOP = "khb_cluster_top"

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
for path in (GATE, CLUSTER / "tests", CLUSTER / "tb", CLUSTER / "model", ROOT / "dv" / "gate", ROOT / "dv" / "tb",
             ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import khb_runner  # noqa: E402


def plugged_case(text):
    module, _, testcase = text.partition(":")
    if not module or not testcase:
        raise argparse.ArgumentTypeError(f"expected module:test, got {text}")
    return module, testcase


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

    netlist = khb_runner.Netlist("gate cluster", TOP, arguments.variant, VARIANTS[arguments.variant])
    cases = CASES + [case for case in arguments.test if case not in CASES]
    if arguments.case:
        unknown = set(arguments.case) - {testcase for _, testcase in cases}
        if unknown:
            netlist.fail(f"no case named {', '.join(sorted(unknown))}")
        cases = [case for case in cases if case[1] in arguments.case]

    netlist.run(arguments.netlist.resolve(), arguments.cell_models.resolve(), MACRO_MODELS,
                arguments.build_dir.resolve(), cases)


if __name__ == "__main__":
    main()

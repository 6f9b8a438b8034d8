#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GATE = Path(__file__).resolve().parent

MACRO_MODELS = ["rtl/common/fakeram_256x64.sv", "rtl/common/fakeregfile_128x64.sv"]

# parameters of each build, as the testbench reads them
VARIANTS = {
    "default": {"KHB_SCRUBBER": "1", "KHB_TRIPLICATE": "1"},
    "lite": {"KHB_SCRUBBER": "0", "KHB_TRIPLICATE": "0"},
}

CASES = [
    ("gate_reset", "reset_from_x"),
    ("gate_traffic", "traffic"),
    ("gate_traffic", "traffic_mix"),
]

for path in (GATE, ROOT / "dv" / "tests", ROOT / "dv" / "tb", ROOT / "dv", ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import khb_runner  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", choices=sorted(VARIANTS), default="default")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cell-models", type=Path, required=True)
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--case", action="append", help="run only these cases")
    arguments = parser.parse_args()

    cases = [case for case in CASES if not arguments.case or case[1] in arguments.case]
    netlist = khb_runner.Netlist("gate", "khb_top", arguments.variant, VARIANTS[arguments.variant])
    netlist.run(arguments.netlist.resolve(), arguments.cell_models.resolve(), MACRO_MODELS,
                arguments.build_dir.resolve(), cases)


if __name__ == "__main__":
    main()

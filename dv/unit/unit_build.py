import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPOSITORY = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPOSITORY / "dv" / "coverage"))

import coverage_build  # noqa: E402

BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]


def listed(list_file):
    lines = (line.split("//")[0].strip() for line in (REPOSITORY / list_file).read_text().splitlines())
    return [line for line in lines if line and not line.startswith(("#", "-", "+"))]


def unit_sources(folders):
    design = [REPOSITORY / line for line in listed("rtl/khb.f") if line.startswith(folders)]
    for folder in folders:
        design += sorted(path for path in (REPOSITORY / folder).glob("*.sv") if path not in design)
    modules = set()
    for path in design:
        modules.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE))

    # checkers whose bind target is part of this build
    checkers = []
    for line in listed("rtl/khb_checkers.f"):
        path = REPOSITORY / line
        targets = re.findall(r"^\s*bind\s+(\w+)", path.read_text(), re.MULTILINE)
        if targets and all(target in modules for target in targets):
            checkers.append(path)
    return design + checkers


class UnitBuild:
    def __init__(self, folder, name, rtl_folders, toplevel, seed):
        self.folder = Path(folder).resolve()
        self.toplevel = toplevel
        self.test_module = f"{name}_tests"
        self.seed = seed
        self.name = name
        self.build_dir = coverage_build.build_root() / f"unit_{name}"
        if str(self.folder) not in sys.path:
            sys.path.insert(0, str(self.folder))
        self.runner = get_runner("verilator")
        self.runner.build(
            sources=unit_sources(rtl_folders) + [self.folder / f"{toplevel}.sv"],
            hdl_toplevel=toplevel,
            build_args=BUILD_ARGS + coverage_build.BUILD_ARGS,
            build_dir=self.build_dir,
        )

    def run(self, testcase):
        try:
            results = self.runner.test(
                hdl_toplevel=self.toplevel,
                test_module=self.test_module,
                test_filter=rf"\.{re.escape(testcase)}$",
                test_dir=self.build_dir,
                build_dir=self.build_dir,
                results_xml=str(self.build_dir / f"{testcase}.xml"),
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{self.seed}"]
                + coverage_build.plusargs(f"unit-{self.name}-{testcase}"),
            )
        except SystemExit as error:
            raise AssertionError(f"{testcase} failed in simulation") from error
        tests, failed = get_results(results)
        assert tests == 1 and failed == 0

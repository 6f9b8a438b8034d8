import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

FOLDER = Path(__file__).resolve().parent
REPOSITORY = FOLDER.parents[2]
sys.path.insert(0, str(REPOSITORY / "dv" / "coverage"))

import coverage_build  # noqa: E402

BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]
OTHER_UNITS = ("khb_cluster_rx", "khb_cluster_parser", "khb_cluster_emitter", "khb_cluster_packer",
               "khb_cluster_tx", "khb_cluster_regs", "khb_cluster_top")
VARIANTS = {"default": 1, "lite": 0}
TESTS = [
    "forward_join",
    "forward_same_position",
    "forward_own_position",
    "full_clusters",
    "array_edges",
    "full_contexts",
    "raw_between",
    "seed_upsets",
    "contexts_busy",
    "header_ready_release",
    "handover_backpressure",
    "cut_events",
    "reset_mid_event",
    "random_events_fast",
    "random_events_stalls",
    "random_dense",
    "one_per_cycle",
]


def listed(list_file):
    lines = (line.split("//")[0].strip() for line in (REPOSITORY / list_file).read_text().splitlines())
    return [line for line in lines if line and not line.startswith(("#", "-", "+"))]


def finder_sources():
    design = [REPOSITORY / line for line in listed("rtl/khb_cluster.f")
              if not Path(line).name.startswith(OTHER_UNITS)]
    modules = set()
    for path in design:
        modules.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE))

    # checkers bound into this build
    checkers = []
    for line in listed("rtl/khb_cluster_checkers.f"):
        path = REPOSITORY / line
        targets = re.findall(r"^\s*bind\s+(\w+)", path.read_text(), re.MULTILINE)
        if targets and all(target in modules for target in targets):
            checkers.append(path)
    return design + checkers + [FOLDER / "khb_cluster_finder_unit.sv"]


class FinderBuild:
    def __init__(self, variant):
        self.variant = variant
        self.build_dir = coverage_build.build_root() / f"unit_cluster_finder_{variant}"
        self.runner = get_runner("verilator")
        self.runner.build(
            sources=finder_sources(),
            hdl_toplevel="khb_cluster_finder_unit",
            parameters={"TRIPLICATE": VARIANTS[variant]},
            build_args=BUILD_ARGS + coverage_build.BUILD_ARGS,
            build_dir=self.build_dir,
        )

    def run(self, testcase):
        try:
            results = self.runner.test(
                hdl_toplevel="khb_cluster_finder_unit",
                test_module="finder_tests",
                test_filter=rf"\.{re.escape(testcase)}$",
                test_dir=self.build_dir,
                build_dir=self.build_dir,
                results_xml=str(self.build_dir / f"{testcase}.xml"),
                plusargs=["+verilator+rand+reset+2", "+verilator+seed+20265"]
                + coverage_build.plusargs(f"cluster-unit-finder-{self.variant}-{testcase}"),
            )
        except SystemExit as error:
            raise AssertionError(f"{testcase} failed in simulation") from error
        tests, failed = get_results(results)
        assert tests == 1 and failed == 0


@pytest.fixture(scope="module", params=list(VARIANTS))
def built(request):
    if str(FOLDER) not in sys.path:
        sys.path.insert(0, str(FOLDER))
    return FinderBuild(request.param)


@pytest.mark.parametrize("testcase", TESTS)
def test_finder(built, testcase):
    built.run(testcase)

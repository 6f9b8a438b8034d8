import re
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
CLUSTER = ROOT / "dv" / "cluster"

for path in (CLUSTER / "tests", CLUSTER / "tb", CLUSTER / "model", ROOT / "dv" / "tb", ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import coverage_build  # noqa: E402
import khb_runner  # noqa: E402

BUILD = coverage_build.build_root() / "cluster_top"
TOPLEVEL = "khb_cluster_top"

VARIANTS = {
    "default": {"TRIPLICATE": 1},
    "lite": {"TRIPLICATE": 0},
}


# every cocotb test of the compressor's top-level modules is a case
def discovered_cases():
    found = []
    for path in sorted((CLUSTER / "tests").glob("cluster_*.py")):
        for name in re.findall(r"^@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", path.read_text(), re.MULTILINE):
            found.append((path.stem, name))
    return found


CASES = discovered_cases()

# long runs first so that the pool ends together
LONG_MODULES = ["cluster_upsets", "cluster_random", "cluster_targets"]
LONG_CASES = ["raw_flag_positions", "raw_stamp_positions", "bypass_switch", "random_credit_return", "event_sizes"]

# expected failures by (variant or "*", testcase), the reason names the open case
LITE_COUNTS = "the lite build keeps one copy of the emitter's counts, so their upset pads or cuts the event"
KNOWN = {
    ("lite", "counts_announced_overflow_start"): LITE_COUNTS,
    ("lite", "counts_announced_overflow_middle"): LITE_COUNTS,
    ("lite", "counts_announced_overflow_end"): LITE_COUNTS,
    ("lite", "counts_announced_clusters"): LITE_COUNTS,
    ("lite", "counts_announced_raws"): LITE_COUNTS,
    ("lite", "counts_sent_overflow_start"): LITE_COUNTS,
    ("lite", "counts_sent_overflow_middle"): LITE_COUNTS,
    ("lite", "counts_sent_overflow_end"): LITE_COUNTS,
    ("lite", "counts_sent_clusters"): LITE_COUNTS,
    ("lite", "counts_sent_raws"): LITE_COUNTS,
    ("lite", "counts_context_clusters"): LITE_COUNTS,
    ("lite", "counts_context_raws"): LITE_COUNTS,
}


def settings(variant, testcase):
    extra_env = {"KHB_TRIPLICATE": str(VARIANTS[variant]["TRIPLICATE"])}
    return (khb_runner.simulation_seed(f"cluster/{variant}/{testcase}"),
            coverage_build.plusargs(f"cluster-{variant}-{testcase}"), extra_env)


def rank(case):
    if case[1] in LONG_MODULES:
        return LONG_MODULES.index(case[1])
    if case[2] in LONG_CASES:
        return len(LONG_MODULES) + LONG_CASES.index(case[2])
    return len(LONG_MODULES) + len(LONG_CASES)


@pytest.fixture(scope="session")
def cluster_simulations(request):
    files = khb_runner.sources("khb_cluster.f", "khb_cluster_checkers.f")
    simulations = khb_runner.Simulations(TOPLEVEL, files, BUILD, VARIANTS, settings)
    return simulations.run_selected(request.session, "test_cluster_top", rank)


@pytest.mark.parametrize("variant,module,testcase",
                         list(khb_runner.parameters(VARIANTS, CASES, KNOWN, strict=True)))
def test_cluster_top(cluster_simulations, variant, module, testcase):
    passed, message = cluster_simulations.results[(variant, module, testcase)]
    assert passed, message

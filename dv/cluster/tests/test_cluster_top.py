import os
import re
import sys
import threading
import xml.etree.ElementTree as ElementTree
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
CLUSTER = ROOT / "dv" / "cluster"

for path in (CLUSTER / "tests", CLUSTER / "tb", CLUSTER / "model", ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import coverage_build  # noqa: E402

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
KNOWN = {}

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
]


def file_list(name):
    sources = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("#", "+", "-")):
            sources.append(ROOT / line)
    return sources


def simulation_seed(variant, testcase):
    return zlib.crc32(f"cluster/{variant}/{testcase}".encode()) % 1000000 + 1


class Simulations:
    def __init__(self):
        self.lock = threading.Lock()
        self.built = {}
        self.results = {}

    def build(self, variant):
        with self.lock:
            owner = variant not in self.built
            if owner:
                self.built[variant] = threading.Event()
        done = self.built[variant]
        if owner:
            try:
                get_runner("verilator").build(
                    sources=file_list("khb_cluster.f") + file_list("khb_cluster_checkers.f"),
                    hdl_toplevel=TOPLEVEL,
                    parameters=VARIANTS[variant],
                    build_args=BUILD_ARGS + coverage_build.BUILD_ARGS,
                    build_dir=BUILD / variant,
                    timescale=("1ns", "1ps"),
                    log_file=BUILD / f"{variant}.build.log",
                )
                done.error = None
            except BaseException as error:
                done.error = f"build of {variant} failed: {error!r}, see {BUILD / f'{variant}.build.log'}"
            done.set()
        done.wait()
        return done.error

    def run(self, variant, module, testcase):
        error = self.build(variant)
        if error:
            return False, error
        run_dir = BUILD / variant / "runs" / testcase
        results = run_dir / "results.xml"
        log = run_dir / "sim.log"
        run_dir.mkdir(parents=True, exist_ok=True)
        results.unlink(missing_ok=True)
        seed = simulation_seed(variant, testcase)
        try:
            get_runner("verilator").test(
                test_module=module,
                test_filter=rf"\.{re.escape(testcase)}$",
                hdl_toplevel=TOPLEVEL,
                hdl_toplevel_lang="verilog",
                build_dir=BUILD / variant,
                test_dir=run_dir,
                results_xml=str(results),
                seed=seed,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
                + coverage_build.plusargs(f"cluster-{variant}-{testcase}"),
                extra_env={
                    "KHB_TRIPLICATE": str(VARIANTS[variant]["TRIPLICATE"]),
                    "KHB_SEED": str(seed),
                },
                log_file=log,
            )
        except BaseException:
            pass
        return self.verdict(results, log, testcase)

    @staticmethod
    def verdict(results, log, testcase):
        tail = ""
        if log.exists():
            tail = "\n".join(log.read_text(errors="replace").splitlines()[-40:])
        if not results.exists():
            return False, f"no results from the simulation (crash or missing file)\n{tail}"
        found = [case for case in ElementTree.parse(results).iter("testcase") if case.get("name") == testcase]
        if len(found) != 1:
            return False, f"{len(found)} results for {testcase}\n{tail}"
        case = found[0]
        if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
            return False, f"{testcase} failed, log {log}\n{tail}"
        return True, ""


def selected(session):
    chosen = []
    for item in session.items:
        callspec = getattr(item, "callspec", None)
        if callspec is not None and item.originalname == "test_cluster_top":
            chosen.append((callspec.params["variant"], callspec.params["module"], callspec.params["testcase"]))
    return chosen


@pytest.fixture(scope="session")
def cluster_simulations(request):
    simulations = Simulations()
    chosen = selected(request.session)
    jobs = int(os.environ.get("KHB_JOBS", os.cpu_count() or 1))

    def rank(case):
        if case[1] in LONG_MODULES:
            return LONG_MODULES.index(case[1])
        if case[2] in LONG_CASES:
            return len(LONG_MODULES) + LONG_CASES.index(case[2])
        return len(LONG_MODULES) + len(LONG_CASES)

    chosen.sort(key=rank)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {case: pool.submit(simulations.run, *case) for case in chosen}
        for case, future in futures.items():
            simulations.results[case] = future.result()
    return simulations


def cases():
    for variant in VARIANTS:
        for module, testcase in CASES:
            marks = []
            reason = KNOWN.get((variant, testcase)) or KNOWN.get(("*", testcase))
            if reason:
                marks.append(pytest.mark.xfail(reason=reason, strict=True))
            yield pytest.param(variant, module, testcase, id=f"{variant}-{testcase}", marks=marks)


@pytest.mark.parametrize("variant,module,testcase", list(cases()))
def test_cluster_top(cluster_simulations, variant, module, testcase):
    passed, message = cluster_simulations.results[(variant, module, testcase)]
    assert passed, message

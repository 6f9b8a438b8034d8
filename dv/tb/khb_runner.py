import os
import re
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

import coverage_build

ROOT = Path(__file__).resolve().parents[2]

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


# a package, interface or common module listed twice would be defined twice
def sources(*names):
    found = []
    for name in names:
        for line in (ROOT / "rtl" / name).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("#", "+", "-")) and ROOT / line not in found:
                found.append(ROOT / line)
    return found


def simulation_seed(key):
    return zlib.crc32(key.encode()) % 1000000 + 1


# a missing results file, a crash and a skipped case all count as failures
def verdict(results, testcase, log=None, tail_lines=40):
    tail = ""
    if log is not None:
        lines = log.read_text(errors="replace").splitlines() if log.exists() else []
        tail = "\n" + "\n".join(lines[-tail_lines:])
    if not results.exists():
        return f"no results from the simulation (crash or missing file){tail}"
    found = [case for case in ElementTree.parse(results).iter("testcase") if case.get("name") == testcase]
    if len(found) != 1:
        return f"{len(found)} results for {testcase}{tail}"
    if any(found[0].find(tag) is not None for tag in ("failure", "error", "skipped")):
        return f"{testcase} failed, log {log}{tail}" if log is not None else f"{testcase} failed"
    return None


def build(top, files, build_dir, log_file, parameters=None, build_args=BUILD_ARGS):
    get_runner("verilator").build(
        sources=files,
        hdl_toplevel=top,
        parameters=parameters or {},
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=log_file,
    )


# the simulation's own exit status is ignored, only its results file decides
def run_case(top, build_dir, module, testcase, seed, plusargs=(), extra_env=None, tail_lines=40):
    run_dir = build_dir / "runs" / testcase
    results = run_dir / "results.xml"
    log = run_dir / "sim.log"
    run_dir.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    try:
        get_runner("verilator").test(
            test_module=module,
            test_filter=rf"\.{re.escape(testcase)}$",
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=run_dir,
            results_xml=str(results),
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
            extra_env={**(extra_env or {}), "KHB_SEED": str(seed)},
            log_file=log,
        )
    except BaseException:
        pass
    return verdict(results, testcase, log, tail_lines)


class Simulations:
    """Build each variant once, on first use, and run the cases of one suite against it."""

    def __init__(self, top, files, folder, variants, settings, tail_lines=40):
        self.top = top
        self.files = files
        self.folder = folder
        self.variants = variants
        self.settings = settings
        self.tail_lines = tail_lines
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
            log_file = self.folder / f"{variant}.build.log"
            try:
                build(self.top, self.files, self.folder / variant, log_file, self.variants[variant],
                      BUILD_ARGS + coverage_build.BUILD_ARGS)
                done.error = None
            except BaseException as error:
                done.error = f"build of {variant} failed: {error!r}, see {log_file}"
            done.set()
        done.wait()
        return done.error

    def run(self, variant, module, testcase):
        error = self.build(variant)
        if error:
            return False, error
        seed, plusargs, extra_env = self.settings(variant, testcase)
        message = run_case(self.top, self.folder / variant, module, testcase, seed, plusargs, extra_env,
                           self.tail_lines)
        return message is None, message or ""

    # every selected case of the test function named, longest first so that the pool ends together
    def run_selected(self, session, test_name, rank):
        chosen = []
        for item in session.items:
            callspec = getattr(item, "callspec", None)
            if callspec is not None and item.originalname == test_name:
                chosen.append((callspec.params["variant"], callspec.params["module"], callspec.params["testcase"]))
        chosen.sort(key=rank)

        jobs = int(os.environ.get("KHB_JOBS", os.cpu_count() or 1))
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = {case: pool.submit(self.run, *case) for case in chosen}
            for case, future in futures.items():
                self.results[case] = future.result()
        return self


# known failures by (variant or "*", testcase), cases of one build only by testcase
def parameters(variants, cases, known, strict=False, only=None):
    for variant in variants:
        for module, testcase in cases:
            if only and testcase in only and variant not in only[testcase][0]:
                continue
            marks = []
            reason = known.get((variant, testcase)) or known.get(("*", testcase))
            if reason:
                marks.append(pytest.mark.xfail(reason=reason, strict=strict))
            yield pytest.param(variant, module, testcase, id=f"{variant}-{testcase}", marks=marks)


# an initial block or a declaration with a value would hide the start from X
INITIAL_VALUE = re.compile(r"^\s*(initial\b|(reg|logic)\b[^;]*=)", re.MULTILINE)

CELL_MODELS = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
]


class Netlist:
    """One synthesized netlist in Icarus, started from X, with each case in its own folder."""

    def __init__(self, label, top, variant, extra_env):
        self.label = label
        self.top = top
        self.variant = variant
        self.extra_env = extra_env

    def fail(self, message):
        print(f"{self.label}: {message}")
        sys.exit(1)

    def sources(self, netlist, cell_dir, macro_models):
        files = [netlist] + [ROOT / name for name in macro_models] + [cell_dir / name for name in CELL_MODELS]
        for path in files:
            if not path.is_file():
                self.fail(f"missing {path}")
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(errors="replace"), flags=re.DOTALL)
            found = INITIAL_VALUE.search(text)
            if found:
                self.fail(f"{path.name} gives a register an initial value: {found.group(0).strip()}")
        return files

    def run(self, netlist, cell_dir, macro_models, build_dir, cases):
        files = self.sources(netlist, cell_dir, macro_models)

        # build
        started = time.monotonic()
        runner = get_runner("icarus")
        try:
            runner.build(
                sources=files,
                hdl_toplevel=self.top,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
                always=True,
                log_file=build_dir / "build.log",
            )
        except BaseException as error:
            self.fail(f"netlist build failed: {error!r}, see {build_dir / 'build.log'}")
        print(f"{self.label}: {self.variant} netlist built in {time.monotonic() - started:.0f} s")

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
                    hdl_toplevel=self.top,
                    hdl_toplevel_lang="verilog",
                    build_dir=build_dir,
                    test_dir=run_dir,
                    results_xml=str(results),
                    extra_env={**self.extra_env, "KHB_SEED": "1", "KHB_NETLIST": "1"},
                    log_file=run_dir / "sim.log",
                )
            except BaseException:
                pass
            message = verdict(results, testcase)
            state = "passed" if message is None else "FAILED"
            print(f"{self.label}: {self.variant} {testcase} {state} in {time.monotonic() - started:.0f} s, "
                  f"log {run_dir / 'sim.log'}")
            if message is not None:
                failures.append(message)

        if failures:
            self.fail("; ".join(failures))
        print(f"{self.label}: every case passed on the {self.variant} netlist")

import os
import re
import sys
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
CHAIN = Path(__file__).resolve().parent
CLUSTER = ROOT / "dv" / "cluster"

for path in (CHAIN, ROOT / "dv" / "tb", CLUSTER / "tb", CLUSTER / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

TOPLEVEL = "khb_cluster_chain"
MODULE = "cluster_chain"
TESTCASE = "hit_buffer_feeds_compressor"

# both blocks in their default builds, without coverage, because the report reads only the runs of each block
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


def build_folder():
    root = Path(os.environ.get("KHB_BUILD_DIR", "build"))
    if not root.is_absolute():
        root = ROOT / root
    return root / "cluster_chain"


def file_list(name):
    sources = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("#", "+", "-")):
            sources.append(ROOT / line)
    return sources


# a package, interface or common module listed twice would be defined twice
def merged(*names):
    sources = []
    for name in names:
        for source in file_list(name):
            if source not in sources:
                sources.append(source)
    return sources


def verdict(results, log):
    tail = ""
    if log.exists():
        tail = "\n".join(log.read_text(errors="replace").splitlines()[-40:])
    if not results.exists():
        return f"no results from the simulation (crash or missing file)\n{tail}"
    found = [case for case in ElementTree.parse(results).iter("testcase") if case.get("name") == TESTCASE]
    if len(found) != 1:
        return f"{len(found)} results for {TESTCASE}\n{tail}"
    if any(found[0].find(tag) is not None for tag in ("failure", "error", "skipped")):
        return f"{TESTCASE} failed, log {log}\n{tail}"
    return None


def test_cluster_chain():
    build = build_folder()
    runner = get_runner("verilator")
    sources = merged("khb.f", "khb_cluster.f") + merged("khb_checkers.f", "khb_cluster_checkers.f")
    try:
        runner.build(
            sources=sources + [CHAIN / "khb_cluster_chain.sv"],
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS,
            build_dir=build,
            timescale=("1ns", "1ps"),
            log_file=build / "build.log",
        )
    except BaseException as error:
        raise AssertionError(f"build failed: {error!r}, see {build / 'build.log'}") from None

    run_dir = build / "runs" / TESTCASE
    run_dir.mkdir(parents=True, exist_ok=True)
    results = run_dir / "results.xml"
    log = run_dir / "sim.log"
    results.unlink(missing_ok=True)
    seed = zlib.crc32(f"cluster-chain/{TESTCASE}".encode()) % 1000000 + 1
    try:
        runner.test(
            test_module=MODULE,
            test_filter=rf"\.{re.escape(TESTCASE)}$",
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=build,
            test_dir=run_dir,
            results_xml=str(results),
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"KHB_SEED": str(seed), "KHB_TRIPLICATE": "1", "KHB_SCRUBBER": "1"},
            log_file=log,
        )
    except BaseException:
        pass
    message = verdict(results, log)
    assert message is None, message

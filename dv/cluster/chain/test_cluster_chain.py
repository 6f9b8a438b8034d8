import os
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
CHAIN = Path(__file__).resolve().parent
CLUSTER = ROOT / "dv" / "cluster"

for path in (CHAIN, ROOT / "dv" / "tb", CLUSTER / "tb", CLUSTER / "model", ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import khb_runner  # noqa: E402

TOPLEVEL = "khb_cluster_chain"
MODULE = "cluster_chain"
TESTCASE = "hit_buffer_feeds_compressor"

# TRIPLICATE applies to both blocks, SCRUBBER to the hit buffer alone
VARIANTS = {
    "default": {"TRIPLICATE": 1, "SCRUBBER": 1},
    "lite": {"TRIPLICATE": 0, "SCRUBBER": 0},
}


def build_folder(variant):
    root = Path(os.environ.get("KHB_BUILD_DIR", "build"))
    if not root.is_absolute():
        root = ROOT / root
    return root / "cluster_chain" / variant


# built without coverage, because the report reads only the runs of each block
def run_variant(variant):
    build = build_folder(variant)
    files = khb_runner.sources("khb.f", "khb_cluster.f", "khb_checkers.f", "khb_cluster_checkers.f")
    try:
        khb_runner.build(TOPLEVEL, files + [CHAIN / "khb_cluster_chain.sv"], build, build / "build.log",
                         VARIANTS[variant])
    except BaseException as error:
        return f"build of {variant} failed: {error!r}, see {build / 'build.log'}"

    # the default build keeps the seed it has always run with
    key = f"cluster-chain/{TESTCASE}" if variant == "default" else f"cluster-chain/{variant}/{TESTCASE}"
    seed = khb_runner.simulation_seed(key)
    extra_env = {f"KHB_{name}": str(value) for name, value in VARIANTS[variant].items()}
    return khb_runner.run_case(TOPLEVEL, build, MODULE, TESTCASE, seed, extra_env=extra_env)


# the selected builds run side by side, so that both cases end together
@pytest.fixture(scope="session")
def chain_results(request):
    chosen = [item.callspec.params["variant"] for item in request.session.items
              if item.originalname == "test_cluster_chain"]
    jobs = int(os.environ.get("KHB_JOBS", os.cpu_count() or 1))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        return dict(zip(chosen, pool.map(run_variant, chosen)))


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_cluster_chain(chain_results, variant):
    message = chain_results[variant]
    assert message is None, message

import os
import sys
from pathlib import Path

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


def build_folder():
    root = Path(os.environ.get("KHB_BUILD_DIR", "build"))
    if not root.is_absolute():
        root = ROOT / root
    return root / "cluster_chain"


# both blocks in their default builds, without coverage, because the report reads only the runs of each block
def test_cluster_chain():
    build = build_folder()
    files = khb_runner.sources("khb.f", "khb_cluster.f", "khb_checkers.f", "khb_cluster_checkers.f")
    try:
        khb_runner.build(TOPLEVEL, files + [CHAIN / "khb_cluster_chain.sv"], build, build / "build.log")
    except BaseException as error:
        raise AssertionError(f"build failed: {error!r}, see {build / 'build.log'}") from None

    seed = khb_runner.simulation_seed(f"cluster-chain/{TESTCASE}")
    message = khb_runner.run_case(TOPLEVEL, build, MODULE, TESTCASE, seed,
                                  extra_env={"KHB_TRIPLICATE": "1", "KHB_SCRUBBER": "1"})
    assert message is None, message

import os
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[2]

# KHB_COVERAGE=1 instruments every simulation build for line, branch and cover-property counts
ENABLED = os.environ.get("KHB_COVERAGE", "0") not in ("", "0")
BUILD_ARGS = ["--coverage-line", "--coverage-user"] if ENABLED else []


def build_root():
    root = Path(os.environ.get("KHB_BUILD_DIR", "build"))
    if not root.is_absolute():
        root = REPOSITORY / root
    # instrumented builds live in their own folder, so a plain build is never reused for coverage
    return root / "coverage" if ENABLED else root


def data_folder():
    return build_root() / "data"


def plusargs(run_name):
    if not ENABLED:
        return []
    # a run that dies must leave no data behind, not the data of an earlier run
    data_file = data_folder() / f"{run_name}.dat"
    data_file.parent.mkdir(parents=True, exist_ok=True)
    data_file.unlink(missing_ok=True)
    return [f"+verilator+coverage+file+{data_file}"]

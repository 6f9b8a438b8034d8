from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/timebase/")
TESTS = [
    "pointer_rules",
    "latency_out_of_range",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "timebase", UNIT_FOLDERS, "khb_timebase_unit", 20267)


@pytest.mark.parametrize("testcase", TESTS)
def test_timebase(built, testcase):
    built.run(testcase)

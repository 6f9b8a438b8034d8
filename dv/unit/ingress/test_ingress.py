from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/ingress/")
TESTS = [
    "protocol_errors_counted",
    "protocol_error_flood",
    "credit_grant_after_reset",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "ingress", UNIT_FOLDERS, "khb_ingress_unit", 20265)


@pytest.mark.parametrize("testcase", TESTS)
def test_ingress(built, testcase):
    built.run(testcase)

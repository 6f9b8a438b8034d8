from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/ingress/")
TESTS = [
    "protocol_errors_counted",
    "protocol_error_flood",
]

# expected failures, the reason names the open case
KNOWN = {
    "protocol_error_flood": "more than 255 violations waiting for their pulse are dropped, so PROTOCOL_ERRORS "
    "counts fewer records than were sent without a credit",
}


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "ingress", UNIT_FOLDERS, "khb_ingress_unit", 20265)


def cases():
    for test in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[test], strict=True)] if test in KNOWN else []
        yield pytest.param(test, marks=marks)


@pytest.mark.parametrize("testcase", list(cases()))
def test_ingress(built, testcase):
    built.run(testcase)

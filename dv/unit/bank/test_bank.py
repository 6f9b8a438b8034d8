from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/bank/")
TESTS = [
    "sweep_and_walk",
    "appends_and_reads_with_bubbles",
    "splice_with_pop_in_flight",
    "random_traffic",
    "quarantine_on_link_read",
    "quarantine_on_pop",
    "corrected_and_flagged_words",
    "scrub_words",
    "reset_in_traffic",
    "quarantine_requests",
    "scrub_meets_read",
    "scrub_meets_append",
    "scrub_meets_splice",
    "scrub_meets_release",
    "scrub_meets_sweep",
    "scrub_double_error",
    "prefetched_link_double_error",
    "both_scrubs_meet_read",
    "both_scrubs_meet_append",
    "both_scrubs_meet_splice",
    "both_scrubs_meet_release",
    "free_list_upsets_in_sweep",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "bank", UNIT_FOLDERS, "khb_bank_unit", 20262)


@pytest.mark.parametrize("testcase", TESTS)
def test_bank(built, testcase):
    built.run(testcase)

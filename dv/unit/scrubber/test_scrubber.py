from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/scrubber/")
TESTS = [
    "walk_every_entry",
    "walk_granted_slots_only",
    "interval_spacing",
    "index_write_back",
    "list_error_quarantines_and_rebuilds",
    "rebuild_one_bank",
    "rebuild_two_banks",
    "second_fault_while_waiting",
    "reset_during_wait",
    "unused_slot_zeroed",
    "unused_slot_at_boundary",
    "untrusted_pass_with_hold",
    "rebuild_waits_for_held_return",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "scrubber", UNIT_FOLDERS, "khb_scrubber_unit", 20264)


@pytest.mark.parametrize("testcase", TESTS)
def test_scrubber(built, testcase):
    built.run(testcase)

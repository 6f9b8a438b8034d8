from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/bank/", "rtl/admission/", "rtl/index/", "rtl/release/")
TESTS = ["reserve_across_release_gap", "quota_across_release_gap", "reload_meets_updates", "hold_until_copy_ends",
         "held_return_behind_due_release", "held_return_after_release_in_phase_5", "held_return_after_release_in_phase_6",
         "held_return_after_release_in_phase_2", "held_return_before_release_due_in_phase_3",
         "held_return_under_release_backlog"]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "admission_release", UNIT_FOLDERS, "khb_admission_release_unit", 20264)


@pytest.mark.parametrize("testcase", TESTS)
def test_admission_release(built, testcase):
    built.run(testcase)

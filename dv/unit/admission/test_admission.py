from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/bank/", "rtl/admission/", "rtl/index/")
TESTS = [
    "reserve_and_pool",
    *[f"threshold_{threshold}" for threshold in range(8)],
    "quotas",
    "slot_count_cap",
    "late_records",
    "forwarding_back_to_back",
    "refusal_flags",
    "release_return_at_reserve",
    "uncorrectable_slot_words",
    "random_mix",
    "random_with_quarantine",
    "quota_change_pool_full",
    "reset_in_traffic",
    "bank_rotation",
    "corrected_slot_words",
    "latency_500",
    "single_bank",
    "readback_in_traffic",
    "banks_out_full_rate",
    "shared_count_double_error",
    "refused_records_never_wait",
    "threshold_refusals_never_wait",
    "pool_full_refusals_never_wait",
    "recount_refusals_never_wait",
    "count_cap_refusals_never_wait",
    "counter_words_in_one_cycle",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "admission", UNIT_FOLDERS, "khb_admission_unit", 20263)


@pytest.mark.parametrize("testcase", TESTS)
def test_admission(built, testcase):
    built.run(testcase)

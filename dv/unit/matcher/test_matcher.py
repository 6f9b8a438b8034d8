from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/matcher/")
TESTS = [
    "windows_one_to_four",
    "overlapping_windows",
    "run_caps",
    "window_change_caps",
    "lost_triggers",
    "held_copies",
    "one_bank_latency_500",
    "held_offer_pending",
    "random_order",
    "uncorrectable_records",
    "lost_flag_next_summary",
    "trigger_phases",
    "latency_changes",
    "burst_of_32",
    "broken_walk",
    "reset_in_traffic",
    "random_stalls",
    "uncorrectable_list_word",
    "quarantined_bank_still_read",
    "long_stall_latency_500",
    "latency_slew_phase_6",
    "event_buffer_upsets",
    "queue_words_in_one_cycle",
    "buffer_words_in_one_cycle",
    "kept_word_upsets",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "matcher", UNIT_FOLDERS, "khb_matcher_unit", 20264)


@pytest.mark.parametrize("testcase", TESTS)
def test_matcher(built, testcase):
    built.run(testcase)

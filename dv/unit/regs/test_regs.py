from pathlib import Path

import pytest
from unit_build import UnitBuild

UNIT_FOLDERS = ("rtl/common/", "rtl/interfaces/", "rtl/regs/")
TESTS = [
    "counter_saturates",
    "protocol_errors_of_all_columns",
    "credit_errors_of_both_channels",
    "state_codewords_of_one_cycle",
    "buffer_and_queue_words_of_one_cycle",
    "back_to_back_reads",
    "read_meets_reset",
]


@pytest.fixture(scope="module")
def built():
    return UnitBuild(Path(__file__).parent, "regs", UNIT_FOLDERS, "khb_regs_unit", 20266)


@pytest.mark.parametrize("testcase", TESTS)
def test_regs(built, testcase):
    built.run(testcase)

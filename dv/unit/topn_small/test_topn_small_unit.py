# ============================================================================
# test_topn_small_unit.py : pytest launcher of the reduced-size selector tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_topn_small"
TESTS = Path(__file__).resolve().parents[1] / "topn" / "topn_tests.py"


@pytest.mark.parametrize("testcase", [
    "random_crossings",
    "crossing_gaps",
    "back_to_back_full",
    "inactive_bank_changes",
    "reset_under_traffic",
    "offsets_per_slot",
    "restart_cuts_crossing",
])
def test_topn_small_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

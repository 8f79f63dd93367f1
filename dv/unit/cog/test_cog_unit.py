# ============================================================================
# test_cog_unit.py : pytest launcher of the position refinement tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_cog_unit"
TESTS = Path(__file__).resolve().parent / "cog_tests.py"


@pytest.mark.parametrize("testcase", [
    "divider_sweep",
    "worked_case",
    "schedule_crossings",
    "restarts",
    "bank_selection",
    "raw_sum_zero",
    "beyond_cluster_range",
    "reset_under_traffic",
])
def test_cog_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

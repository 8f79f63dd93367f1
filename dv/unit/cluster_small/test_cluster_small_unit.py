# ============================================================================
# test_cluster_small_unit.py : pytest launcher of the eight-column cluster tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_cluster_small"
TESTS = Path(__file__).resolve().parents[1] / "cluster" / "cluster_tests.py"


@pytest.mark.parametrize("testcase", [
    "random_showers_both_modes",
    "random_masks_3x3",
    "saturated_towers",
    "equal_maxima_and_plateaus",
    "fractions_0_and_1",
    "fractions_32_and_63",
])
def test_cluster_small_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

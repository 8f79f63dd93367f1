# ============================================================================
# test_cluster_unit.py : pytest launcher of the cluster unit tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_cluster_unit"
TESTS = Path(__file__).resolve().parent / "cluster_tests.py"


@pytest.mark.parametrize("testcase", [
    "random_showers_both_modes",
    "random_masks_3x3",
    "saturated_towers",
    "equal_maxima_and_plateaus",
    "fractions_0_and_1",
    "fractions_32_and_63",
])
def test_cluster_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

# ============================================================================
# test_pi0_unit.py : pytest launcher of the neutral-pion tag tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_pi0"
TESTS = Path(__file__).resolve().parent / "pi0_tests.py"


@pytest.mark.parametrize("testcase", [
    "worked_case",
    "mass_boundaries",
    "largest_separation",
    "equal_ets",
    "many_photons",
    "fewer_than_two",
    "min_et_boundary",
    "flag_values",
    "enable_per_bank",
    "largest_mass",
    "random_crossings",
    "restarts",
    "reset_under_traffic",
    "bank_registers",
])
def test_pi0_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

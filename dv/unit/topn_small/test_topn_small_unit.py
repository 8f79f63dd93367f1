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
    "pion_random_crossings",
    "pion_consecutive_crossings",
    "pion_pair_saturation",
    "pion_beside_photon",
    "pion_counts_and_ties",
    "pion_two_leads_per_sender",
    "pion_block7",
    "pion_hcal_source",
    "et_bits_7_4",
    "pion_restart_cuts",
    "pion_inactive_bank_changes",
])
def test_topn_small_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

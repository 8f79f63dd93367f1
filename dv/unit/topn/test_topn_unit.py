# ============================================================================
# test_topn_unit.py : pytest launcher of the top-n selector tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_topn"
TESTS = Path(__file__).resolve().parent / "topn_tests.py"


@pytest.mark.parametrize("testcase", [
    "random_crossings",
    "crossing_gaps",
    "back_to_back_full",
    "all_inputs_equal",
    "ties_at_threshold",
    "counts_and_shortfall",
    "minimum_et_boundary",
    "saturated_inputs",
    "types_per_slot",
    "inactive_bank_changes",
    "reset_under_traffic",
    "quiet_after_reset",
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
def test_topn_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

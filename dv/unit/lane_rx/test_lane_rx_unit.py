# ============================================================================
# test_lane_rx_unit.py : pytest launcher of the lane receiver tests
# ============================================================================
from pathlib import Path

import pytest

import sim

TOPLEVEL = "epc_lane_rx"
TESTS = Path(__file__).resolve().parent / "lane_rx_tests.py"


@pytest.mark.parametrize("testcase", [
    "sync_hunt_confirm_lock",
    "lock_loss_after_four_misses",
    "force_hunt",
    "crc_error_every_word",
    "valid_drop_every_word",
    "marker_errors",
    "bx_latency_check",
    "window_boundaries",
    "pending_and_main_clear",
    "refused_headers_write_nothing",
    "tags_and_rows",
    "lane_status_latency",
    "counter_clear",
    "counter_saturation",
])
def test_lane_rx_unit(testcase):
    sim.run(TOPLEVEL, TESTS, testcase=testcase)

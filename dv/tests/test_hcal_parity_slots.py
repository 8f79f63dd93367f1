# ============================================================================
# test_hcal_parity_slots.py : match LUT parity errors in the outer slots
# ============================================================================
import cocotb
import numpy as np
import pytest

import sim
from model import hcal
from tb.cases import seed_of
from test_hcal import (PARITY_VALID, REG_PARITY_STATUS, check_frames, check_parity_report,
                       directed_cases, finish, parity_run)

HIT_CROSSING = 18
FOUR_SLOTS   = "highest of four"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def parity_errors_in_slots_0_and_3(dut):
    """Bad rows in slots 0 and 3 of a block that routes all four slots.

    Slots 1 and 2 still match, slot 0 is the one PARITY_STATUS records, and the
    crossing is degraded.
    """
    rng = np.random.default_rng(seed_of("test_hcal_parity_slots", "parity_errors_in_slots_0_and_3"))
    case = next(item for item in directed_cases()[0] if item.name == FOUR_SLOTS)
    outcome, results = await parity_run(dut, rng, case, (3, 0), HIT_CROSSING)
    env = outcome.env

    reads = [crossing for crossing, (_, _, result, _) in enumerate(results) if result.parity_error]
    assert reads == [HIT_CROSSING], f"stimulus reads a bad row in crossings {reads}"
    check_frames(outcome, results)

    error = hcal.first_parity_error(results[HIT_CROSSING][2].combined)
    assert {read.slot for read in results[HIT_CROSSING][2].combined[case.block].parity} == {0, 3}
    await check_parity_report(outcome, error, results[HIT_CROSSING][0])
    await env.write(REG_PARITY_STATUS, PARITY_VALID)
    finish(outcome)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["parity_errors_in_slots_0_and_3"])
def test_hcal_parity_slots(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

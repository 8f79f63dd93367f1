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
# Checks
# ----------------------------------------------------------------------------
def check_reference(case, expected):
    """The model's result for the hit crossing is the one worked out by hand.

    Slot 0 is the lowest failing slot, and slot 1 still brings the highest
    ECAL ET. Returns the error that PARITY_STATUS must record.
    """
    _, _, result, degraded = expected
    error = hcal.first_parity_error(result.combined)
    assert {read.slot for read in result.combined[case.block].parity} == {0, 3}
    assert error.slot == 0, f"the lowest failing slot is 0, the model records {error.slot}"
    word = result.max_words[case.block]
    seen = (word & 0x3FF, word >> 10 & 0x3F, word >> 16 & 3)
    assert seen == (case.et, case.address, case.flags), f"slots 1 and 2 give {seen}"
    assert degraded, "the crossing with the parity errors is not degraded"
    return error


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

    error = check_reference(case, results[HIT_CROSSING])
    await check_parity_report(outcome, error, results[HIT_CROSSING][0])
    await env.write(REG_PARITY_STATUS, PARITY_VALID)
    if await env.read(REG_PARITY_STATUS):
        outcome.report("PARITY_STATUS not cleared by writing 1 to VALID")
    finish(outcome)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["parity_errors_in_slots_0_and_3"])
def test_hcal_parity_slots(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

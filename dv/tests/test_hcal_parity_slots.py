# ============================================================================
# test_hcal_parity_slots.py : match LUT parity errors in the outer slots
# ============================================================================
from dataclasses import replace

import cocotb
import numpy as np
import pytest

import sim
from model import hcal, showers
from model.frames import Mode
from tb.cases import hcal_case_tables, seed_of
from test_hcal import (IRQ_PARITY, PARITY_VALID, REG_IRQ_STATUS, REG_PARITY_STATUS, HcalPlan,
                       case_image, check_frames, directed_cases, execute,
                       expected_results, finish, hcal_bank, hcal_crossing, random_hcal_lanes)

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
    crossings = directed_cases()
    route, lut = hcal_case_tables("directed")
    case = next(item for item in crossings[0] if item.name == FOUR_SLOTS)
    rows = {(slot, hcal.lut_row(case.address, case.ecal[case.routes[slot]][1])) for slot in (3, 0)}

    lanes = []
    for crossing in range(30):
        if crossing == HIT_CROSSING:
            lanes.append(hcal_crossing(case_image([case]), case.ecal))
        else:
            lanes.append(random_hcal_lanes(showers.shower_image(rng, showers=3), rng))
    bad = [[(slot, row) in rows for row in range(hcal.LUT_ROWS)] for slot in range(hcal.SLOTS)]
    bank = replace(hcal_bank(route, lut), hcal_parity_bad=bad)
    plan = HcalPlan(Mode.HCAL, [bank], lanes, inject={0: rows}, irq_enable=IRQ_PARITY)
    outcome = await execute(dut, plan)
    results = expected_results(plan, outcome)
    env = outcome.env

    reads = [crossing for crossing, (_, _, result, _) in enumerate(results) if result.parity_error]
    assert reads == [HIT_CROSSING], f"stimulus reads a bad row in crossings {reads}"
    check_frames(outcome, results)

    error = hcal.first_parity_error(results[HIT_CROSSING][2].combined)
    assert {read.slot for read in results[HIT_CROSSING][2].combined[case.block].parity} == {0, 3}
    want = hcal.parity_status(error, results[HIT_CROSSING][0])
    status = await env.read(REG_PARITY_STATUS)
    if status != want:
        outcome.report(f"PARITY_STATUS 0x{status:08x}, expected 0x{want:08x}")
    if not await env.read(REG_IRQ_STATUS) & IRQ_PARITY:
        outcome.report("IRQ_STATUS.PARITY not set")
    await env.write(REG_PARITY_STATUS, PARITY_VALID)
    finish(outcome)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["parity_errors_in_slots_0_and_3"])
def test_hcal_parity_slots(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

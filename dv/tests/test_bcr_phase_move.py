# ============================================================================
# test_bcr_phase_move.py : crossings after a BCR that keeps the BX ID
# ============================================================================
import cocotb
import pytest

import sim
from model.chip import OUT_CAND, OUT_MAXIMA
from model.frames import Mode
from model.lanepath import PHASES, consumed_lanes
from tb.cases import seed_of
from test_failover import failover_plan
from test_hcal_lut_bcr import SPACING, PhaseMoveRun
from test_lane_path import MAIN_TO_HEADER, at_cycle, delays_for

ZERO_PAYLOAD = "the first crossing read after a timeline move leaves with a zero payload"


@cocotb.test()
async def first_crossing_after_move(dut):
    """BCR errors in phases 0 to 8 that keep the BX ID: the next crossing keeps its data."""
    seed = seed_of("test_bcr_phase_move", "first_crossing_after_move")
    plan = failover_plan(seed, mode=Mode.ECAL, crossings=8 + (SPACING + 1) * (PHASES - 1) + 12,
                         failover_en=0)
    plan.delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    run = PhaseMoveRun(dut, plan)
    await run.start()
    await run.sync()

    moves = []
    previous = run.bcr_cycles[0] + PHASES * 8
    for phase in range(PHASES - 1):
        cycle = previous + 1 + PHASES * SPACING + phase
        await at_cycle(run.env, cycle - 20)
        await run.set_offset_for(cycle)
        await run.bcr(cycle)
        moves.append(cycle)
        previous = cycle
    await run.env.until(moves[-1] + PHASES * 12)
    await run.finish()
    run.run_model()

    # the crossing checked in the cycle after the BCR passed every lane and lies outside the
    # restart window, so only the BCR error window flags it
    errors = []
    for phase, cycle in enumerate(moves):
        check = run.model_cycle(cycle) + 1
        rel = next(rel for rel in run.result.releases["main"] if rel.check_cycle == check)
        assert all(rel.passed[lane] for lane in consumed_lanes("main", Mode.ECAL)), phase
        for lane in (OUT_MAXIMA, OUT_CAND):
            frame = run.result.frame_at(lane, check + MAIN_TO_HEADER)
            assert frame is not None and frame.degraded, (phase, lane)
            seen, present = run.out_words(lane, frame.header_cycle)
            if not all(present) or seen != frame.words:
                errors.append(f"BCR in phase {phase}, output lane {lane}: payload "
                              f"{[hex(word) for word in seen[1:9]]}")
    dut._log.info(f"{len(errors)} of {2 * len(moves)} frames differ from the model")
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_crossing_after_move"]
KNOWN = {"first_crossing_after_move": pytest.mark.xfail(reason=ZERO_PAYLOAD, strict=True)}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_bcr_phase_move(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

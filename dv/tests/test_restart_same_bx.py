# ============================================================================
# test_restart_same_bx.py : BCR restart onto the BX ID just sent
# ============================================================================
import random
from typing import List

import cocotb
import pytest

import sim
from model.frames import FRAME_WORDS, Mode, used_lanes
from model.lanepath import NUM_LANES, PHASES
from tb.cases import seed_of
from tb.env import MAIN_TO_HEADER
from test_failover import FailoverPlan, FailoverRun, failover_plan
from test_hcal_repeated_bx import RepeatRun
from test_lane_path import delays_for
from test_spy_timeline import judge_lanes

MODULE        = "test_restart_same_bx"
LANE_CROSSINGS = (0, 1, 2)
FIRST_BCR     = 12
BEFORE_ERROR  = 16
ERROR_WINDOW  = 32
TAIL          = 16
LEAST_CLEAN   = 10


# ----------------------------------------------------------------------------
# Plan and run
# ----------------------------------------------------------------------------
def restart_plan(seed: int, release_phase: int, crossings: int) -> FailoverPlan:
    """ECAL lanes at ``crossings`` whole crossings of latency, odd lanes a few cycles more.

    Even physical lanes send their header at phase 0, so a restart in phase 0
    meets their frames exactly on a header.
    """
    plan = failover_plan(seed, mode=Mode.ECAL, failover_en=0)
    rng = random.Random(seed)
    plan.latencies = [PHASES * crossings + (rng.randrange(1, PHASES) if lane % 2 else 0)
                      for lane in range(NUM_LANES)]
    plan.delay = delays_for(plan.latencies, plan.remap, release_phase, slack=1)
    return plan


class SameBxRun(RepeatRun):
    """ECAL shower traffic from the timer after reset, with BCRs aimed at a BX ID."""

    payloads = FailoverRun.payloads


def repeated_pairs(run: SameBxRun, cut: int) -> List[int]:
    """Physical lanes whose frames of crossings ``cut`` and ``cut + 1`` carry one BX ID,
    ten cycles apart."""
    lanes = []
    sent = run.env.serializer.sent
    for lane in range(NUM_LANES):
        first, second = sent.get((lane, cut)), sent.get((lane, cut + 1))
        if first is None or second is None:
            continue
        if first.frame.bx == second.frame.bx and second.cycle - first.cycle == PHASES:
            lanes.append(lane)
    return lanes


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def restart_same_bx(dut, release_phase: int, crossings: int):
    """A natural first BCR, then a BCR error whose restart acts in timer phase 0 and loads
    the BX ID of the crossing that has just ended.

    Every sender repeats that BX ID ``crossings`` crossings behind, so each lane
    sends two frames with one BX ID ten cycles apart. Every frame of the four
    output lanes is compared with the model in both directions, and inside the
    restart windows every whole frame must be flagged with its lane ID and type.
    """
    seed = seed_of(MODULE, "restart") + 10 * crossings + release_phase
    plan = restart_plan(seed, release_phase, crossings)
    run = SameBxRun(dut, plan)
    origin, now = await run.start_from_reset()
    env = run.env

    # first BCR on the timer's own phase 0 and BX ID, then the repeat
    first = origin + PHASES * (now + FIRST_BCR)
    await run.aim(first, -1)
    error = first + PHASES * BEFORE_ERROR
    cut, _ = env.timeline.locate(error - 1)
    await run.aim(error, 0)
    await env.until(error + PHASES * (ERROR_WINDOW + plan.delay.align + TAIL))
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    pulse = run.model_cycle(run.bcr_cycles[-1])
    assert timeline.jumps == [pulse] and timeline.bcr_errors == [pulse], \
        f"model jumps {timeline.jumps}, BCR errors {timeline.bcr_errors}, pulse {pulse}"
    assert run.result.commit_cycles, "the commit never fired"
    repeated = repeated_pairs(run, cut)
    assert len(repeated) == len(used_lanes(Mode.ECAL)), \
        f"only lanes {repeated} sent the BX ID twice"

    # every frame in both directions, the restart windows by section 5.1
    expected = [{frame.header_cycle + origin: frame for frame in lane_frames}
                for lane_frames in run.result.frames]
    lane_ids = {epoch: bank.out_lane_id for epoch, bank in run.banks().items()}
    begin = env.timeline.start(now + 2) + MAIN_TO_HEADER
    tally = judge_lanes(expected, [monitor.frames for monitor in env.monitors],
                        [run.bcr_cycles[-1]], lane_ids, begin, env.cycle - FRAME_WORDS - 1)
    problems = list(tally.problems)
    problems += [f"monitor, cycle {cycle}: {text}" for cycle, text in env.monitor_errors()
                 if cycle >= begin]
    problems += run.check_counters()

    # the crossings read after the error window leave clean again
    late = env.timeline.start(env.timeline.locate(error)[0] + ERROR_WINDOW + plan.delay.align + 1)
    clean = [frame for frame in run.result.frames[0]
             if frame.header_cycle + origin >= late and not frame.degraded]
    dut._log.info(f"RELEASE_PHASE {release_phase}, lane latency {crossings} crossings, DELAY "
                  f"{plan.delay}, restart in cycle {error} on BX {run.aims[-1].bx}: "
                  f"{tally.equal} frames equal to the model ({tally.clean} clean), "
                  f"{tally.flagged} flagged in the windows, {tally.cut} cut, "
                  f"{len(problems)} problems")
    assert not problems, f"{len(problems)} problems:\n" + "\n".join(problems[:24])
    assert tally.flagged >= 4, f"only {tally.flagged} flagged frames in the restart windows"
    assert len(clean) >= LEAST_CLEAN and tally.clean >= 8 * LEAST_CLEAN, \
        f"{len(clean)} clean maxima frames after the error window, {tally.clean} clean in all"


# ----------------------------------------------------------------------------
# Cases, one cocotb test per release phase and lane latency
# ----------------------------------------------------------------------------
def case_name(release_phase: int, crossings: int) -> str:
    return f"phase{release_phase}_latency{crossings}"


def _case(release_phase: int, crossings: int):
    async def case(dut):
        await restart_same_bx(dut, release_phase, crossings)

    case.__name__ = case.__qualname__ = case_name(release_phase, crossings)
    case.__doc__ = (f"RELEASE_PHASE {release_phase}, every lane {crossings} crossings late, "
                    f"restart onto the BX ID just sent.")
    return cocotb.test()(case)


for _phase in range(PHASES):
    for _crossings in LANE_CROSSINGS:
        globals()[case_name(_phase, _crossings)] = _case(_phase, _crossings)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [case_name(phase, crossings) for phase in range(PHASES) for crossings in LANE_CROSSINGS]


@pytest.mark.parametrize("testcase", TESTS)
def test_restart_same_bx(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

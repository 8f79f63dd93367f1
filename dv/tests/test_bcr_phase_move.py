# ============================================================================
# test_bcr_phase_move.py : crossings after a BCR that keeps the BX ID
# ============================================================================
import cocotb
import pytest

import sim
from model.chip import OUT_CAND, OUT_MAXIMA
from model.frames import Mode
from model.frames import FRAME_WORDS
from model.lanepath import BCR_EFFECT, PHASES, consumed_lanes
from tb.cases import seed_of
from test_failover import failover_plan
from test_hcal_lut_bcr import SPACING, PhaseMoveRun
from test_lane_path import MAIN_TO_HEADER, at_cycle, delays_for

FIRST_RESTART_PHASE = 4


@cocotb.test()
async def first_crossing_after_move(dut):
    """BCR errors acting in phases 1 to 9 that keep the BX ID: the next crossing keeps its data."""
    seed = seed_of("test_bcr_phase_move", "first_crossing_after_move")
    plan = failover_plan(seed, mode=Mode.ECAL, crossings=8 + (SPACING + 1) * (PHASES - 1) + 12,
                         failover_en=0)
    plan.delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    run = PhaseMoveRun(dut, plan)
    await run.start()
    await run.sync()

    moves = []
    previous = run.effect(0) + PHASES * 8
    for phase in range(1, PHASES):
        effect = previous + PHASES * SPACING + phase
        await at_cycle(run.env, effect - 20 - BCR_EFFECT)
        await run.set_offset_for(effect)
        await run.restart_at(effect)
        moves.append(effect)
        previous = effect
    await run.env.until(moves[-1] + PHASES * 12)
    await run.finish()
    run.run_model()

    # the crossing checked in the cycle of the restart passed every lane and lies outside the
    # restart window, so only the BCR error window flags it
    errors = []
    for phase, cycle in enumerate(moves, start=1):
        check = run.model_cycle(cycle)
        rel = next(rel for rel in run.result.releases["main"] if rel.check_cycle == check)
        assert all(rel.passed[lane] for lane in consumed_lanes("main", Mode.ECAL)), phase
        for lane in (OUT_MAXIMA, OUT_CAND):
            frame = run.result.frame_at(lane, check + MAIN_TO_HEADER)
            assert frame is not None and frame.degraded, (phase, lane)
            seen, present = run.out_words(lane, frame.header_cycle)
            if not all(present) or seen != frame.words:
                errors.append(f"restart in phase {phase}, output lane {lane}: payload "
                              f"{[hex(word) for word in seen[1:9]]}")
    dut._log.info(f"{len(errors)} of {2 * len(moves)} frames differ from the model")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def first_bcr_keeps_bx(dut):
    """Senders follow the timer from reset, and the first BCR moves only its phase.

    Every frame of a crossing read before the restart is degraded, because the
    timer is not synchronized yet.
    """
    seed = seed_of("test_bcr_phase_move", "first_bcr_keeps_bx")
    plan = failover_plan(seed, mode=Mode.ECAL, crossings=60, failover_en=0)
    plan.delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    run = PhaseMoveRun(dut, plan)
    origin, now = await run.start_from_reset()
    env = run.env

    effect = origin + PHASES * (now + 30) + FIRST_RESTART_PHASE
    await at_cycle(env, effect - 20 - BCR_EFFECT)
    await run.set_offset_for(effect)
    await run.restart_at(effect)
    await env.until(effect + PHASES * 20)
    await run.finish()
    run.run_model()
    assert not run.result.timeline.bcr_errors

    # the crossings sent before the BCR and from the second one after it match the model
    first_header = run.model_cycle(effect) + MAIN_TO_HEADER
    run.skip_windows.append((run.model_cycle(effect) - FRAME_WORDS, first_header + 1))
    sent = run.model_cycle(env.timeline.start(now + 2))
    errors = run.compare(since=sent)
    assert not errors, "\n".join(errors)

    # before the restart only degraded frames leave
    early = [frame for lane_frames in run.result.frames for frame in lane_frames
             if sent <= frame.release.check_cycle < run.model_cycle(effect)]
    assert early and all(frame.degraded for frame in early)
    check = run.model_cycle(effect)
    rel = next(rel for rel in run.result.releases["main"] if rel.check_cycle == check)
    assert all(rel.passed[lane] for lane in consumed_lanes("main", Mode.ECAL))
    for lane in (OUT_MAXIMA, OUT_CAND):
        frame = run.result.frame_at(lane, check + MAIN_TO_HEADER)
        seen, present = run.out_words(lane, frame.header_cycle)
        assert not frame.degraded and all(present), lane
        assert seen == frame.words, f"output lane {lane}: {[hex(word) for word in seen[:9]]}"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_crossing_after_move", "first_bcr_keeps_bx"]


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_phase_move(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

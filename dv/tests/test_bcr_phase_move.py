# ============================================================================
# test_bcr_phase_move.py : crossings after a BCR that keeps the BX ID
# ============================================================================
import cocotb
import pytest

import sim
from model.chip import OUT_CAND, OUT_MAXIMA
from model.frames import FRAME_WORDS, FrameType, Mode, OutLane, parse_frame
from model.lanepath import BCR_EFFECT, CHECK_OFFSET, OUT_AFTER_CHECK, PHASES, consumed_lanes
from tb.cases import seed_of
from test_failover import failover_plan
from test_hcal_lut_bcr import SPACING, PhaseMoveRun
from test_lane_path import MAIN_TO_HEADER, at_cycle, delays_for

FIRST_RESTART_PHASE = 4
LANE_POINTS         = {OutLane.MAXIMA: "main", OutLane.CANDIDATES: "main",
                       OutLane.HALO_LEFT: "left", OutLane.HALO_DOWN: "down"}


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


def frames_before_restart(run, check: int) -> tuple:
    """Whole frames at the pins of crossings read before the restart in model cycle ``check``.

    They lie in the window that compare() skips. Returns their number and the
    ones without the degraded bit.
    """
    whole, clean = 0, []
    for lane, point in LANE_POINTS.items():
        first_clean = check + CHECK_OFFSET[point] + OUT_AFTER_CHECK[point]
        for header in range(check - FRAME_WORDS, first_clean):
            words, present = run.out_words(int(lane), header)
            parsed = parse_frame(words)
            if not all(present) or not parsed.ok or parsed.frame.ftype == FrameType.IDLE:
                continue
            whole += 1
            if not parsed.frame.degraded:
                clean.append(f"{lane.name} header in cycle {run.env_cycle(header)}")
    return whole, clean


def halo_after_restart(run, check: int, last_header: int) -> tuple:
    """Halo frames read after the restart with headers up to ``last_header``, against the model.

    Returns their number and the differences.
    """
    count, wrong = 0, []
    for lane in (OutLane.HALO_LEFT, OutLane.HALO_DOWN):
        point = LANE_POINTS[lane]
        first_clean = check + CHECK_OFFSET[point] + OUT_AFTER_CHECK[point]
        for frame in run.result.frames[lane]:
            if not first_clean <= frame.header_cycle <= last_header:
                continue
            count += 1
            seen, present = run.out_words(int(lane), frame.header_cycle)
            if not all(present) or seen != frame.words:
                wrong.append(f"{lane.name}: {run._diff(frame, seen)}, out_valid {present}")
    return count, wrong


@cocotb.test()
async def first_bcr_keeps_bx(dut):
    """Senders follow the timer from reset, and the first BCR moves only its phase.

    Every frame of a crossing read before the restart is degraded, because the
    timer is not synchronized yet, and so is every crossing read in the 32
    schedule crossings after it, because the BCR moves the timeline.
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
    whole, clean = frames_before_restart(run, check)
    dut._log.info(f"{whole} whole frames of crossings read before the restart in the window")
    assert whole, "no whole frame of a crossing read before the restart"
    assert not clean, f"frames read before the restart and not degraded: {clean}"

    # the first crossing read after it passes every lane and keeps its data, and the move
    # flags it (section 5.1)
    rel = next(rel for rel in run.result.releases["main"] if rel.check_cycle == check)
    assert all(rel.passed[lane] for lane in consumed_lanes("main", Mode.ECAL))
    for lane in (OUT_MAXIMA, OUT_CAND):
        frame = run.result.frame_at(lane, check + MAIN_TO_HEADER)
        seen, present = run.out_words(lane, frame.header_cycle)
        assert frame.degraded and all(present), lane
        assert seen == frame.words, f"output lane {lane}: {[hex(word) for word in seen[:9]]}"

    # halo frames read after it leave inside the skipped window and match the model
    halo, wrong = halo_after_restart(run, check, first_header)
    dut._log.info(f"{halo} halo frames read after the restart compared inside the window")
    assert halo, "no halo frame read after the restart inside the skipped window"
    assert not wrong, "\n".join(wrong)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_crossing_after_move", "first_bcr_keeps_bx"]


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_phase_move(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_first_bcr_window.py : degraded window of the first BCR
# ============================================================================
from dataclasses import dataclass
from typing import List, Optional, Tuple

import cocotb
import pytest

import sim
from model import frames
from model.chip import OUT_CAND, OUT_HALO_DOWN, OUT_HALO_LEFT, OUT_MAXIMA
from model.frames import FrameType, Mode
from model.lanepath import BCR_DISTURB, BCR_EFFECT, NUM_LANES, PHASES, consumed_lanes
from tb.cases import seed_of
from tb.env import Delay, HALO_TO_HEADER, MAIN_TO_HEADER
from test_failover import failover_plan
from test_hcal_lut_bcr import PhaseMoveRun
from test_lane_path import RESET_SYNC, at_cycle, restart_skip, schedule_starts

CASE_DELAY    = Delay(h_left=4, h_down=4, align=7, phase=0)
BCR_LEAD      = 20
FIRST_BX      = 18
CLEAN_AFTER   = 4
HALO_LANES    = (OUT_HALO_LEFT, OUT_HALO_DOWN)
SELECTOR_SLOTS = [(20, 0, 4), (20, 1, 4), (20, 2, 4)]


@dataclass
class Case:
    """A first BCR in ``phase`` of BX ID B that loads BCR_OFFSET B + ``move``.

    The lanes send ``crossings`` whole crossings and a few cycles after the
    crossing start, so that headers reach the pins two cycles after the pulse
    and pass their window check on the new timeline.
    """

    phase: int
    move: int
    release_phase: int = 0
    crossings: int = 1

    @property
    def natural(self) -> bool:
        return self.phase == PHASES - BCR_EFFECT and self.move == 1

    @property
    def latency(self) -> int:
        return PHASES * self.crossings + (self.phase + 2) % PHASES

    @property
    def reaches_old_frames(self) -> bool:
        """A frame sent before the restart is stored on the new timeline's slots.

        Its window check in t + 4 uses the new read points only when they have
        loaded by then, at RELEASE_PHASE 0 or 1.
        """
        return not self.natural and self.release_phase <= 1

    def __str__(self) -> str:
        return (f"BCR in phase {self.phase}, BCR_OFFSET B{self.move:+d}, "
                f"RELEASE_PHASE {self.release_phase}, latency {self.latency}")


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class FirstBcrRun(PhaseMoveRun):
    """Senders and a commit on the timer from reset, then one first BCR."""

    async def begin(self, previous: Optional["FirstBcrRun"]) -> Tuple[int, int]:
        if previous is None:
            return await self.start_from_reset()
        await self.follow(previous)
        origin = self.last_reset() + 1 + RESET_SYNC
        self.env.timeline.segment_orbits = {}
        now, self.commit_bx, self.arm_cycle = await self.env.start_from_reset(origin)
        return origin, now


def case_plan(seed: int, mode: int, case: Case):
    plan = failover_plan(seed, mode=mode, crossings=60, failover_en=0)
    plan.latencies = [case.latency] * NUM_LANES
    plan.delay = Delay(CASE_DELAY.h_left, CASE_DELAY.h_down, CASE_DELAY.align,
                       case.release_phase)
    if mode == Mode.HCAL:
        # an empty match LUT keeps the setup short, the lane path is what is tested
        plan.hcal_lut = [[0] * len(rows) for rows in plan.hcal_lut]
    if mode == Mode.SELECTOR:
        plan.sel_slots = list(SELECTOR_SLOTS)
        plan.source_kind = 0xF0F0
    return plan


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def schedule_of(lane: int, header: int) -> int:
    """Offset-0 cycle of the schedule crossing whose read sent the header in ``header``."""
    return header - (HALO_TO_HEADER if lane in HALO_LANES else MAIN_TO_HEADER)


def rule_errors(run: FirstBcrRun, first: int, window_end: int) -> Tuple[int, List[str]]:
    """Whole frames read in a schedule crossing that begins before ``window_end`` must be
    degraded (section 5.1). Returns how many were seen and the ones without the flag."""
    last = len(run.result.timeline.phase) - frames.FRAME_WORDS
    seen, errors = 0, []
    for lane in range(frames.NUM_OUT_LANES):
        for header in range(first, last):
            if schedule_of(lane, header) >= window_end:
                break
            words, present = run.out_words(lane, header)
            if not all(present) or not frames.is_marker(words[0]):
                continue
            parsed = frames.parse_frame(words)
            if not parsed.ok or parsed.frame.ftype == FrameType.IDLE:
                continue
            seen += 1
            if not parsed.frame.degraded:
                errors.append(f"output lane {lane}: BX {parsed.frame.bx} with header in cycle "
                              f"{run.env_cycle(header)} not degraded")
    return seen, errors


def old_timeline_reads(run: FirstBcrRun, effect: int, window_end: int) -> List[int]:
    """BX IDs read clean of their lanes in the window from frames sent before the restart."""
    result = run.result
    mode = run.plan.mode
    found = []
    for rel in result.releases["main"]:
        if not effect <= rel.check_cycle < window_end:
            continue
        lanes = consumed_lanes("main", mode)
        if not lanes or not all(rel.passed[lane] for lane in lanes):
            continue
        headers = []
        for lane in lanes:
            trace = result.traces[rel.bank.remap[lane]]
            stored = [frame.header_cycle for frame in trace.frames
                      if frame.accepted and frame.bx == rel.bx
                      and frame.header_cycle < rel.check_cycle]
            headers.append(max(stored))
        if max(headers) < effect:
            found.append(rel.bx)
    return found


def clean_after(run: FirstBcrRun, window_end: int) -> List[str]:
    """The model's frames after the window are clean, so a window too long fails compare()."""
    errors = []
    lanes = [OUT_MAXIMA] if run.plan.mode == Mode.SELECTOR else [OUT_MAXIMA, OUT_HALO_LEFT]
    for lane in lanes:
        after = [frame for frame in run.result.frames[lane]
                 if window_end <= frame.release.check_cycle][:CLEAN_AFTER]
        if len(after) < CLEAN_AFTER or any(frame.degraded for frame in after):
            errors.append(f"output lane {lane}: the model has {len(after)} frames after the "
                          f"window, degraded {[frame.degraded for frame in after]}")
    return errors


# ----------------------------------------------------------------------------
# One case
# ----------------------------------------------------------------------------
async def run_case(dut, seed: int, mode: int, case: Case,
                   previous: Optional[FirstBcrRun]) -> Tuple[FirstBcrRun, List[str]]:
    plan = case_plan(seed, mode, case)
    run = FirstBcrRun(dut, plan, previous.env if previous else None)
    _, now = await run.begin(previous)
    env = run.env
    sent = env.timeline.start(now + 2)

    # BCR_OFFSET for the move, then the pulse in the chosen phase of BX ID B
    bx = now + FIRST_BX
    pulse = env.timeline.start(bx) + case.phase
    offset = (bx + case.move) % plan.orbit
    await at_cycle(env, pulse - BCR_LEAD)
    await env.set_orbit(offset=offset)
    run.offset_writes.append((env.cycle, offset))
    await run.bcr(pulse)

    effect = pulse + BCR_EFFECT
    end = effect + case.release_phase + PHASES * (BCR_DISTURB + plan.delay.align + CLEAN_AFTER + 2)
    await env.until(end + MAIN_TO_HEADER)
    await run.finish()
    run.run_model()

    label = f"{Mode(mode).name}, {case}"
    timeline = run.result.timeline
    model_pulse = run.model_cycle(pulse)
    model_effect = model_pulse + BCR_EFFECT
    errors = []
    if timeline.jumps != ([] if case.natural else [model_pulse]) or timeline.bcr_errors:
        errors.append(f"model moves {timeline.jumps} and BCR errors {timeline.bcr_errors}, "
                      f"pulse in model cycle {model_pulse}")
    starts = schedule_starts(timeline, model_pulse)
    window_end = model_effect if case.natural else starts[BCR_DISTURB]

    # every frame before the end of the window carries the flag
    first = run.model_cycle(sent)
    seen, problems = rule_errors(run, first, window_end)
    errors += problems[:10]
    if seen < 4 * frames.NUM_OUT_LANES // (2 if mode == Mode.SELECTOR else 1):
        errors.append(f"{seen} whole frames before the end of the window")

    # the stimulus reaches frames kept from the old timeline, and clean frames after the window
    old = old_timeline_reads(run, model_effect, window_end)
    if case.reaches_old_frames and not old:
        errors.append("no crossing read in the window from frames sent before the BCR")
    errors += clean_after(run, window_end)

    # every frame against the model outside the frames that the restart may cut
    if not case.natural:
        run.skip_windows.append(restart_skip(timeline, model_pulse))
    errors += run.compare(since=first) + run.check_counters()
    dut._log.info(f"{label}: {seen} frames flagged up to the window end, crossings {old} read "
                  f"from frames sent before the BCR, compared {run.compared}")
    return run, [f"{label}: {text}" for text in errors]


async def run_cases(dut, mode: int, cases: List[Case], name: str):
    seed = seed_of("test_first_bcr_window", name)
    previous, errors = None, []
    for index, case in enumerate(cases):
        previous, found = await run_case(dut, seed + index, mode, case, previous)
        errors += found
    assert not errors, "\n".join(errors[:30])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def first_bcr_ecal(dut):
    """ECAL: the moves B + 3 in phase 5, B - 2 in phase 0, one cycle back in phase 8 and B - 1
    at RELEASE_PHASE 6, and a natural first BCR, which starts no window."""
    cases = [Case(5, 3), Case(0, -2, 1, 2), Case(8, 1), Case(3, -1, 6, 2),
             Case(PHASES - BCR_EFFECT, 1, 6)]
    await run_cases(dut, Mode.ECAL, cases, "first_bcr_ecal")


@cocotb.test()
async def first_bcr_hcal(dut):
    """HCAL: the moves B + 3 in phase 5 and B - 1 in phase 2."""
    await run_cases(dut, Mode.HCAL, [Case(5, 3), Case(2, -1, 1, 2)], "first_bcr_hcal")


@cocotb.test()
async def first_bcr_selector(dut):
    """Selector: the moves B + 3 in phase 5 and B - 3 in phase 9."""
    await run_cases(dut, Mode.SELECTOR, [Case(5, 3), Case(9, -3, 0, 2)], "first_bcr_selector")


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_bcr_ecal", "first_bcr_hcal", "first_bcr_selector"]


@pytest.mark.parametrize("testcase", TESTS)
def test_first_bcr_window(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

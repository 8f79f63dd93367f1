# ============================================================================
# test_failover_disabled_latch.py : latches of lanes taken out of use
# ============================================================================
import random
from dataclasses import replace
from typing import List, Tuple

import cocotb
import pytest

import sim
from model.config import BankConfig
from model.frames import Frame, Mode
from model.lanepath import Failover, expected_types
from tb.cases import seeds_of
from test_failover import (DEATH, TARGET_COST, FailoverRun, checked_range, failover_plan,
                           finished, used_lanes)
from test_failover_commit import CHANGE, POINTS, check_clean, expect, users

LATER        = CHANGE + 20
CROSSINGS    = LATER + 20
REPAIR       = CHANGE + 4
ENABLE_AGAIN = CHANGE + 24
HCAL_UNUSED  = 22
SEEDS        = seeds_of("test_failover_disabled_latch", "disabled_lane_frees_spare")


def lanes_of(seed: int, index: int):
    """Lane A (0 to 7, lane 0 on the first seed), lane B (8 to 15) and B's move delay."""
    rng = random.Random(seed)
    first = 0 if index == 0 else rng.randrange(8)
    return first, rng.randrange(8, 16), rng.randrange(2)


def drops_of(run: FailoverRun, logical: int) -> List[str]:
    """Points that dropped the latch of ``logical``, once each."""
    return sorted(point for point, _, lane in run.result.failover.drops if lane == logical)


def cost_of(run: FailoverRun, logical: int, first: int, last: int) -> List[int]:
    """Main point crossings from ``first`` on in which ``logical`` fails."""
    return [crossing for crossing in range(first, last)
            if not run.release("main", crossing).passed[logical]]


def check_takeover(run: FailoverRun, logical: int, death: int, last: int):
    """``logical`` costs at most TARGET_COST crossings, then reads the spare clean."""
    lost = cost_of(run, logical, death, last)
    _, degraded = run.silent_errors(death, last)
    run.dut._log.info(f"lane {logical}: failed at the main point in crossings {lost}, "
                      f"degraded maxima frames {degraded}")
    assert len(lost) <= TARGET_COST and degraded == lost, (lost, degraded)
    assert all(crossing < death + TARGET_COST for crossing in lost), lost
    expect(run, logical, range(death + TARGET_COST, last), passed=True, spare=True)
    for point in POINTS:
        for crossing in range(death + TARGET_COST, last):
            assert not run.release(point, crossing).degraded, (point, crossing)


# ----------------------------------------------------------------------------
# LANE_ENABLE commit
# ----------------------------------------------------------------------------
async def disabled_lane_frees_spare(dut, index: int):
    """Latched lane A is disabled by a commit, lane B fails 200 cycles later and takes the spare."""
    seed = SEEDS[index]
    disabled, failed, shift = lanes_of(seed, index)
    plan = failover_plan(seed, crossings=CROSSINGS, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(disabled, DEATH)
    run.move(disabled, DEATH, LATER + shift)
    run.kill(failed, LATER)
    run.move(failed, LATER + shift)
    enable = run.bank().lane_enable & ~(1 << disabled)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    first, last = check_clean(run)
    assert last >= LATER + 2 * TARGET_COST, last
    expect(run, disabled, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, disabled, range(CHANGE, last), passed=False, spare=False)
    for point in POINTS:
        for crossing in range(first, LATER):
            assert not run.release(point, crossing).degraded, (point, crossing)
    check_takeover(run, failed, LATER, last)

    # every user of A drops its latch once, in its first evaluation of the new epoch
    assert drops_of(run, disabled) == sorted(users(disabled, plan.mode)), run.result.failover.drops
    assert run.failover_counts[plan.remap[disabled]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


@cocotb.test()
async def disabled_lane_frees_spare_0(dut):
    """Lane 0 latched at all three points, then disabled."""
    await disabled_lane_frees_spare(dut, 0)


@cocotb.test()
async def disabled_lane_frees_spare_1(dut):
    """A lane of 1 to 7 latched at the main and down points, then disabled."""
    await disabled_lane_frees_spare(dut, 1)


@cocotb.test()
async def disabled_lane_frees_spare_2(dut):
    """A lane of 1 to 7 latched at the main and down points, then disabled."""
    await disabled_lane_frees_spare(dut, 2)


@cocotb.test()
async def enabled_again_reads_primary(dut):
    """Lane 0 latched, disabled, repaired and enabled again: every point reads its primary."""
    seed = seeds_of("test_failover_disabled_latch", "enabled_again_reads_primary")[0]
    plan = failover_plan(seed, crossings=ENABLE_AGAIN + 16, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH, REPAIR)
    run.move(0, DEATH, REPAIR + 2)
    first_bank = run.bank()
    disabled = first_bank.lane_enable & ~1
    await run.commit_after_sync(CHANGE, lane_enable=disabled)
    await run.commit(first_bank, ENABLE_AGAIN)
    await finished(run)

    # a latch kept through the disabled epochs would read the spare's standby frames
    first, last = check_clean(run)
    assert last >= ENABLE_AGAIN + 2 * TARGET_COST, last
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, ENABLE_AGAIN), passed=False, spare=False)
    expect(run, 0, range(ENABLE_AGAIN, last), passed=True, spare=False)
    for point in POINTS:
        for crossing in range(DEATH, last):
            assert not run.release(point, crossing).degraded, (point, crossing)
    assert drops_of(run, 0) == sorted(POINTS), run.result.failover.drops
    assert run.failover_counts[plan.remap[0]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# Chip-mode commit
# ----------------------------------------------------------------------------
class ModeChangeRun(FailoverRun):
    """ECAL senders that switch to the frame types of each committed chip mode at its crossing."""

    def __init__(self, dut, plan, modes: List[Tuple[int, int]]):
        super().__init__(dut, plan)
        self.modes = sorted(modes)
        self.words = {}

    def mode_at(self, crossing: int) -> int:
        mode = self.plan.mode
        for first, later in self.modes:
            if crossing >= first:
                mode = later
        return mode

    def payloads(self, crossing: int) -> List[List[int]]:
        lanes = super().payloads(crossing)
        mode = self.mode_at(crossing)
        if mode == Mode.ECAL:
            return lanes
        key = (mode, crossing % self.plan.pool)
        if key not in self.words:
            count = 4 if mode == Mode.HCAL else 16
            self.words[key] = [[int(word) for word in self.rng.integers(0, 1 << 18, size=8)]
                               for _ in range(count)]
        if mode == Mode.HCAL:
            return lanes[:18] + self.words[key] + lanes[22:]
        return self.words[key] + lanes[16:]

    def frame(self, logical: int, crossing: int, bx: int) -> Frame:
        # a lane unused in the mode keeps its ECAL type
        kind = expected_types(self.mode_at(crossing))[logical]
        if kind is None:
            kind = expected_types(Mode.ECAL)[logical]
        return Frame(bx=bx, lane_id=logical, ftype=kind, payload=self.payloads(crossing)[logical])


@cocotb.test()
async def mode_commit_frees_spare(dut):
    """Preshower lane 22 latched in ECAL mode, a commit to HCAL mode, then lane B fails."""
    seed = seeds_of("test_failover_disabled_latch", "mode_commit_frees_spare")[0]
    _, failed, shift = lanes_of(seed, 1)
    plan = failover_plan(seed, crossings=CROSSINGS, spare_idle=True)
    run = ModeChangeRun(dut, plan, [(CHANGE, Mode.HCAL)])
    assert HCAL_UNUSED not in used_lanes(Mode.HCAL)
    run.kill(HCAL_UNUSED, DEATH)
    run.move(HCAL_UNUSED, DEATH, LATER + shift)
    run.kill(failed, LATER)
    run.move(failed, LATER + shift)
    enable = sum(1 << lane for lane in used_lanes(Mode.HCAL))
    await run.commit_after_sync(CHANGE, chip_mode=Mode.HCAL, lane_enable=enable)
    await finished(run)

    first, last = check_clean(run)
    assert last >= LATER + 2 * TARGET_COST, last
    for crossing in range(DEATH, CHANGE):
        rel = run.release("main", crossing)
        assert rel.passed[HCAL_UNUSED] and rel.spare_used[HCAL_UNUSED], crossing
    for point in POINTS:
        for crossing in range(first, LATER):
            rel = run.release(point, crossing)
            assert not rel.degraded, (point, crossing)
            assert rel.bank.chip_mode == (Mode.HCAL if crossing >= CHANGE else Mode.ECAL)
    check_takeover(run, failed, LATER, last)
    assert drops_of(run, HCAL_UNUSED) == ["main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[HCAL_UNUSED]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


@cocotb.test()
async def selector_epoch_frees_halo_latches(dut):
    """Lane 0 latched at every point, a selector epoch, then ECAL again with the spare on standby.

    The halo points evaluate no lane in selector mode, so they drop the latch and read the
    repaired primary when ECAL mode returns. The main point uses lane 0 in both modes and keeps
    its latch, so it reads the standby spare until FAILOVER_CLEAR.
    """
    seed = seeds_of("test_failover_disabled_latch", "selector_epoch_frees_halo_latches")[0]
    plan = failover_plan(seed, crossings=ENABLE_AGAIN + 24, spare_idle=True)
    run = ModeChangeRun(dut, plan, [(CHANGE, Mode.SELECTOR), (ENABLE_AGAIN, Mode.ECAL)])
    clear = ENABLE_AGAIN + plan.delay.align + 2
    run.kill(0, DEATH, REPAIR)
    run.move(0, DEATH, ENABLE_AGAIN)
    first_bank = run.bank()
    await run.commit_after_sync(CHANGE, chip_mode=Mode.SELECTOR,
                                lane_enable=sum(1 << lane for lane in used_lanes(Mode.SELECTOR)))
    await run.commit(first_bank, ENABLE_AGAIN)
    await run.failover_clear(clear)
    await finished(run)

    first, last = checked_range(run)
    assert last >= clear + 2 * TARGET_COST, last
    for start, stop in ((first, CHANGE), (ENABLE_AGAIN, last)):
        errors, _ = run.silent_errors(start, stop)
        assert not errors, "\n".join(errors[:8])
    for crossing in range(DEATH, ENABLE_AGAIN):
        rel = run.release("main", crossing)
        assert rel.passed[0] and rel.spare_used[0] and not rel.degraded, crossing
    for point in ("left", "down"):
        for crossing in range(ENABLE_AGAIN, last):
            rel = run.release(point, crossing)
            assert rel.passed[0] and not rel.spare_used[0] and not rel.degraded, (point, crossing)
    lost = [crossing for crossing in range(ENABLE_AGAIN, last)
            if run.release("main", crossing).degraded]
    assert lost and lost == list(range(ENABLE_AGAIN, lost[-1] + 1)) and lost[-1] < clear, lost
    assert drops_of(run, 0) == ["down", "left"], run.result.failover.drops
    assert run.failover_counts[plan.remap[0]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# Model rule
# ----------------------------------------------------------------------------
def evaluate(failover: Failover, point: str, cycle: int, bank: BankConfig, new_lane=None):
    """One evaluation as the release makes it. Returns the latches it saw."""
    seen = list(failover.begin(point, cycle, bank))
    if new_lane is not None:
        failover.latched[point][new_lane] = True
    failover.end(point, new_lane)
    return seen


def test_model_drops_lanes_not_evaluated():
    """Each point drops a latch before it evaluates a crossing whose bank takes the lane from it."""
    failover = Failover()
    ecal = BankConfig(lane_enable=sum(1 << lane for lane in used_lanes(Mode.ECAL)),
                      failover_en=1, spare_en=1)
    without_5 = replace(ecal, lane_enable=ecal.lane_enable & ~(1 << 5))
    hcal = replace(ecal, chip_mode=Mode.HCAL)
    selector = replace(ecal, chip_mode=Mode.SELECTOR)

    # LANE_ENABLE, point by point
    evaluate(failover, "main", 10, ecal, 5)
    evaluate(failover, "down", 11, ecal, 5)
    assert evaluate(failover, "main", 20, ecal)[5]
    assert not any(evaluate(failover, "main", 30, without_5))
    assert evaluate(failover, "down", 31, ecal)[5]
    assert not any(evaluate(failover, "down", 41, without_5))
    assert not any(evaluate(failover, "main", 50, ecal))

    # chip mode: lane 22 is unused in HCAL mode, lane 16 in selector mode, where the
    # halo points evaluate no lane at all
    evaluate(failover, "main", 60, ecal, 22)
    assert not any(evaluate(failover, "main", 70, hcal))
    evaluate(failover, "left", 71, hcal, 0)
    evaluate(failover, "main", 80, hcal, 16)
    assert evaluate(failover, "left", 81, hcal)[0]
    assert not any(evaluate(failover, "main", 90, selector))
    assert not any(evaluate(failover, "left", 91, selector))
    evaluate(failover, "main", 100, selector, 3)
    assert evaluate(failover, "main", 110, selector)[3]
    assert [(point, lane) for point, _, lane in failover.drops] == \
        [("main", 5), ("down", 5), ("main", 22), ("main", 16), ("left", 0)]


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "disabled_lane_frees_spare_0",
    "disabled_lane_frees_spare_1",
    "disabled_lane_frees_spare_2",
    "enabled_again_reads_primary",
    "mode_commit_frees_spare",
    "selector_epoch_frees_halo_latches",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_failover_disabled_latch(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_failover_drop_probe.py : latch drops of lanes a commit retires
# ============================================================================
import random
from dataclasses import replace
from typing import List, Tuple

import cocotb
import pytest

import sim
from model.config import BankConfig
from model.frames import Mode
from tb.cases import seed_of
from tb.env import Delay
from test_failover import (DEATH, TARGET_COST, FailoverRun, checked_range, failover_plan,
                           finished, used_lanes)
from test_failover_commit import CHANGE, POINTS, check_clean, expect, hcal_run, users
from test_failover_disabled_latch import (ENABLE_AGAIN, LATER, REPAIR, ModeChangeRun,
                                          check_takeover, drops_of, evaluate)
from model.lanepath import BCR_EFFECT, PHASES, Failover
from test_failover_bcr_latch import CLEAN_AFTER, latch_plan
from test_failover_commit import HCAL_UNUSED
from test_failover_more import (BCR_WINDOW, evaluation_cycle, latch_events, next_read,
                                second_spare, selector_errors, widen_align)
from test_lane_path import restart_flags, restart_skip, schedule_starts

MODULE       = "test_failover_drop_probe"
CROSSINGS    = LATER + 20
TWO_COMMITS  = ENABLE_AGAIN + 20
# The HCAL commit also writes the 32 ROUTE words under traffic, so it is armed later.
HCAL_AGAIN   = ENABLE_AGAIN + 12
SHORT_ORBIT  = 64
HALO_COLUMN  = 17
SOURCE_KINDS = 1 << 6 | 1 << 11
SEL_SLOTS    = [(20, 0, 4), (20, 1, 4), (0, 2, 4)]
SECOND_DEATH = REPAIR + 6
# A primary back from silence locks on two frames and writes the third.
LOCK_FRAMES  = 2


def pick(seed: int, first: int, last: int, count: int = 1) -> List[int]:
    return random.Random(seed).sample(range(first, last), count)


def degraded_at(run: FailoverRun, point: str, first: int, last: int) -> List[int]:
    return [crossing for crossing in range(first, last)
            if run.release(point, crossing).degraded]


def without(bank_enable: int, *lanes: int) -> int:
    for lane in lanes:
        bank_enable &= ~(1 << lane)
    return bank_enable


def check_latches(run: FailoverRun, wanted: List[Tuple[int, int, str]]):
    """Every point sets exactly the latches (crossing, lane) listed for it."""
    for point in POINTS:
        mine = sorted((crossing, lane) for crossing, lane, name in wanted if name == point)
        assert latch_events(run, point) == mine, (point, latch_events(run, point), mine)


# ----------------------------------------------------------------------------
# Orderings against the commit
# ----------------------------------------------------------------------------
def tighten(plan):
    """H_LEFT equal to H_DOWN and ALIGN one above, still covering every lane."""
    delay = plan.delay
    plan.delay = Delay(h_left=delay.h_down, h_down=delay.h_down, align=delay.h_down + 1,
                       phase=delay.phase)
    assert delay.align <= plan.delay.align, delay


async def takeover(dut, name: str, disabled: int, failed: int, tight: bool = False):
    """B is moved onto the spare one crossing before the commit that disables latched A."""
    seed = seed_of(MODULE, name)
    plan = failover_plan(seed, crossings=CHANGE + 24, spare_idle=True)
    if tight:
        tighten(plan)
    run = FailoverRun(dut, plan)
    run.kill(disabled, DEATH)
    run.move(disabled, DEATH, CHANGE - 1)
    run.kill(failed, CHANGE - 1)
    run.move(failed, CHANGE - 1)
    enable = without(run.bank().lane_enable, disabled)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    # a point that holds A's latch fails both lanes in CHANGE - 1, a free point latches B there
    first, last = check_clean(run)
    holders = users(disabled, plan.mode)
    expect(run, disabled, range(DEATH, CHANGE - 1), passed=True, spare=True)
    expect(run, disabled, [CHANGE - 1], passed=False, spare=True)
    expect(run, disabled, range(CHANGE, last), passed=False, spare=False)
    expect(run, failed, range(CHANGE, last), passed=True, spare=True)
    wanted = [(DEATH, disabled, point) for point in holders]
    for point in users(failed, plan.mode):
        rel = run.release(point, CHANGE - 1)
        free = point not in holders
        assert rel.passed[failed] == free and rel.spare_used[failed] == free, point
        wanted.append((CHANGE - 1 if free else CHANGE, failed, point))
    for point in POINTS:
        lost = [CHANGE - 1] if point in holders else []
        assert degraded_at(run, point, first, last) == lost, point

    check_latches(run, wanted)
    assert drops_of(run, disabled) == sorted(holders), run.result.failover.drops
    assert run.failover_counts[plan.remap[disabled]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


@cocotb.test()
async def takeover_in_drop_evaluation(dut):
    """A of 0 to 7 latched, B of 8 to 15 latched in each point's drop evaluation."""
    seed = seed_of(MODULE, "takeover_in_drop_evaluation")
    await takeover(dut, "takeover_in_drop_evaluation", pick(seed, 0, 8)[0],
                   pick(seed + 1, 8, 16)[0])


@cocotb.test()
async def takeover_with_tight_delays(dut):
    """Lane 0 dropped at all three points with H_LEFT equal to H_DOWN and ALIGN one above."""
    seed = seed_of(MODULE, "takeover_with_tight_delays")
    await takeover(dut, "takeover_with_tight_delays", 0, pick(seed, 8, 16)[0], tight=True)


@cocotb.test()
async def points_latch_apart(dut):
    """Lane 0 takes the spare at the free left point one crossing before main and down."""
    seed = seed_of(MODULE, "points_latch_apart")
    await takeover(dut, "points_latch_apart", pick(seed, 1, 8)[0], 0)


@cocotb.test()
async def clear_in_drop_evaluation(dut):
    """FAILOVER_CLEAR in the main point's evaluation that drops A and latches B."""
    seed = seed_of(MODULE, "clear_in_drop_evaluation")
    disabled, = pick(seed, 1, 8)
    failed, = pick(seed + 1, 8, 16)
    plan = failover_plan(seed, crossings=CHANGE + 24, spare_idle=True)
    run = FailoverRun(dut, plan)
    widen_align(run, 3)
    run.kill(disabled, DEATH)
    run.move(disabled, DEATH, CHANGE)
    run.kill(failed, CHANGE)
    run.move(failed, CHANGE)
    enable = without(run.bank().lane_enable, disabled)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    clear = evaluation_cycle(run, "main", CHANGE)
    await run.failover_clear_at(clear)
    await finished(run)

    # main keeps the latch it sets in the cleared evaluation, down loses its own and sets it again
    first, last = check_clean(run)
    for point in POINTS:
        assert not degraded_at(run, point, first, last), point
    expect(run, disabled, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, failed, range(CHANGE, last), passed=True, spare=True)
    again = next_read(run, "down", clear)
    assert CHANGE < again < last, again
    check_latches(run, [(DEATH, disabled, "down"), (DEATH, disabled, "main"),
                        (CHANGE, failed, "down"), (again, failed, "down"),
                        (CHANGE, failed, "main")])
    assert drops_of(run, disabled) == ["down", "main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[disabled]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


@cocotb.test()
async def latch_drop_latch(dut):
    """A latched in the last crossing before the commit, B latched in the one after it."""
    seed = seed_of(MODULE, "latch_drop_latch")
    disabled, = pick(seed, 0, 8)
    failed, = pick(seed + 1, 8, 16)
    plan = failover_plan(seed, crossings=CHANGE + 24, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(disabled, CHANGE - 1)
    run.move(disabled, CHANGE - 1, CHANGE + 1)
    run.kill(failed, CHANGE + 1)
    run.move(failed, CHANGE + 1)
    enable = without(run.bank().lane_enable, disabled)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    # a standby spare takes each lane in its first failing crossing, so nothing is lost
    first, last = check_clean(run)
    expect(run, disabled, [CHANGE - 1], passed=True, spare=True)
    expect(run, disabled, range(CHANGE, last), passed=False, spare=False)
    expect(run, failed, range(first, CHANGE + 1), passed=True, spare=False)
    expect(run, failed, range(CHANGE + 1, last), passed=True, spare=True)
    for point in POINTS:
        assert not degraded_at(run, point, first, last), point
    check_latches(run, [(CHANGE - 1, disabled, point) for point in users(disabled, plan.mode)]
                  + [(CHANGE + 1, failed, point) for point in users(failed, plan.mode)])
    assert run.failover_counts[plan.remap[disabled]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


@cocotb.test()
async def halo_column_off_at_wrap(dut):
    """Halo column 17 latched, switched off by a commit at BX ID 0 of a 64-crossing orbit."""
    seed = seed_of(MODULE, "halo_column_off_at_wrap")
    failed, = pick(seed, 0, 16)
    shift = seed % 2
    plan = failover_plan(seed, crossings=CROSSINGS, spare_idle=True, orbit=SHORT_ORBIT,
                         bcr_offset=(SHORT_ORBIT - CHANGE % SHORT_ORBIT) % SHORT_ORBIT)
    run = FailoverRun(dut, plan)
    run.kill(HALO_COLUMN, DEATH)
    run.move(HALO_COLUMN, DEATH, LATER + shift)
    run.kill(failed, LATER)
    run.move(failed, LATER + shift)
    enable = without(run.bank().lane_enable, HALO_COLUMN)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    first, last = check_clean(run)
    assert last >= LATER + 2 * TARGET_COST, last
    for point in POINTS:
        assert run.release(point, CHANGE).bx == 0, point
        assert run.release(point, CHANGE - 1).bx == SHORT_ORBIT - 1, point
    expect(run, HALO_COLUMN, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, HALO_COLUMN, range(CHANGE, last), passed=False, spare=False)
    for point in POINTS:
        assert not degraded_at(run, point, first, LATER), point
    check_takeover(run, failed, LATER, last)
    assert drops_of(run, HALO_COLUMN) == ["down", "main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[HALO_COLUMN]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# Other chip modes
# ----------------------------------------------------------------------------
@cocotb.test()
async def hcal_maxima_lane_disabled(dut):
    """HCAL mode: a latched unerased ECAL maxima lane is disabled, then a tower lane fails."""
    seed = seed_of(MODULE, "hcal_maxima_lane_disabled")
    disabled, = pick(seed, 18, 22)
    failed, = pick(seed + 1, 0, 16)
    shift = seed % 2
    run = hcal_run(dut, seed)
    plan = run.plan
    plan.crossings = CROSSINGS
    run.kill(disabled, DEATH)
    run.move(disabled, DEATH, LATER + shift)
    run.kill(failed, LATER)
    run.move(failed, LATER + shift)
    enable = without(run.bank().lane_enable, disabled)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    first, last = check_clean(run)
    assert last >= LATER + 2 * TARGET_COST, last
    expect(run, disabled, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, disabled, range(CHANGE, last), passed=False, spare=False)
    for point in POINTS:
        assert not degraded_at(run, point, first, LATER), point
    check_takeover(run, failed, LATER, last)
    assert drops_of(run, disabled) == ["main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[disabled]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


def check_selector_takeover(run: FailoverRun, failed: int, start: int, last: int):
    """Candidate frames right or degraded, ``failed`` costs at most TARGET_COST from LATER."""
    errors, degraded = selector_errors(run, start, last)
    assert not errors, "\n".join(errors[:8])
    run.dut._log.info(f"lane {failed}: degraded selector crossings {degraded}")
    assert len(degraded) <= TARGET_COST, degraded
    assert all(LATER <= crossing < LATER + TARGET_COST for crossing in degraded), degraded
    for crossing in range(LATER + TARGET_COST, last):
        rel = run.release("main", crossing)
        assert rel.passed[failed] and rel.spare_used[failed], crossing


@cocotb.test()
async def selector_source_disabled(dut):
    """Selector mode: latched source lane 6 is disabled, then source lane 11 fails."""
    seed = seed_of(MODULE, "selector_source_disabled")
    shift = seed % 2
    plan = failover_plan(seed, mode=Mode.SELECTOR, crossings=CROSSINGS, spare_idle=True,
                         source_kind=SOURCE_KINDS, sel_slots=SEL_SLOTS)
    run = FailoverRun(dut, plan)
    run.kill(6, DEATH)
    run.move(6, DEATH, LATER + shift)
    run.kill(11, LATER)
    run.move(11, LATER + shift)
    enable = without(run.bank().lane_enable, 6)
    await run.commit_after_sync(CHANGE, lane_enable=enable)
    await finished(run)

    first, last = checked_range(run)
    assert last >= LATER + 2 * TARGET_COST, last
    check_selector_takeover(run, 11, first, last)
    expect(run, 6, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 6, range(CHANGE, last), passed=False, spare=False)
    check_latches(run, [(DEATH, 6, "main"), (LATER + shift, 11, "main")])
    assert drops_of(run, 6) == ["main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[6]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[11]] == 1, run.failover_counts


@cocotb.test()
async def selector_mode_retires_halo_column(dut):
    """Halo column 17 latched in ECAL mode, a commit to selector mode, then a source lane fails."""
    seed = seed_of(MODULE, "selector_mode_retires_halo_column")
    failed, = pick(seed, 0, 16)
    shift = seed % 2
    plan = failover_plan(seed, crossings=CROSSINGS, spare_idle=True, sel_slots=SEL_SLOTS,
                         source_kind=1 << failed)
    run = ModeChangeRun(dut, plan, [(CHANGE, Mode.SELECTOR)])
    run.kill(HALO_COLUMN, DEATH)
    run.move(HALO_COLUMN, DEATH, LATER + shift)
    run.kill(failed, LATER)
    run.move(failed, LATER + shift)
    enable = sum(1 << lane for lane in used_lanes(Mode.SELECTOR))
    await run.commit_after_sync(CHANGE, chip_mode=Mode.SELECTOR, lane_enable=enable)
    await finished(run)

    first, last = checked_range(run)
    assert last >= LATER + 2 * TARGET_COST, last
    errors, degraded = run.silent_errors(first, CHANGE)
    assert not errors and not degraded, (errors[:8], degraded)
    check_selector_takeover(run, failed, CHANGE, last)
    for crossing in range(DEATH, CHANGE):
        for point in ("down", "main"):
            rel = run.release(point, crossing)
            assert rel.passed[HALO_COLUMN] and rel.spare_used[HALO_COLUMN], (point, crossing)
    for point in POINTS:
        assert not degraded_at(run, point, first, LATER), point
    check_latches(run, [(DEATH, HALO_COLUMN, "down"), (DEATH, HALO_COLUMN, "main"),
                        (LATER + shift, failed, "main")])
    assert drops_of(run, HALO_COLUMN) == ["down", "main"], run.result.failover.drops
    assert run.failover_counts[plan.remap[HALO_COLUMN]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# Two commits
# ----------------------------------------------------------------------------
@cocotb.test()
async def enabled_again_while_dead(dut):
    """A latched, disabled, then enabled again with its primary still dead: latched anew."""
    seed = seed_of(MODULE, "enabled_again_while_dead")
    lane, = pick(seed, 0, 16)
    plan = failover_plan(seed, crossings=TWO_COMMITS, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(lane, DEATH)
    run.move(lane, DEATH)
    first_bank = run.bank()
    await run.commit_after_sync(CHANGE, lane_enable=without(first_bank.lane_enable, lane))
    await run.commit(first_bank, ENABLE_AGAIN)
    await finished(run)

    # the first evaluation of the third epoch finds the point free and the spare passing
    first, last = check_clean(run)
    assert last >= ENABLE_AGAIN + 2 * TARGET_COST, last
    expect(run, lane, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, lane, range(CHANGE, ENABLE_AGAIN), passed=False, spare=False)
    expect(run, lane, range(ENABLE_AGAIN, last), passed=True, spare=True)
    for point in POINTS:
        assert not degraded_at(run, point, DEATH, last), point
    check_latches(run, [(crossing, lane, point) for point in users(lane, plan.mode)
                        for crossing in (DEATH, ENABLE_AGAIN)])
    assert drops_of(run, lane) == sorted(users(lane, plan.mode)), run.result.failover.drops
    assert run.failover_counts[plan.remap[lane]] == 2, run.failover_counts


@cocotb.test()
async def disabled_with_failover_off(dut):
    """Lane 0 latched, disabled in an epoch with FAILOVER_EN clear, enabled again repaired."""
    seed = seed_of(MODULE, "disabled_with_failover_off")
    plan = failover_plan(seed, crossings=TWO_COMMITS, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH, REPAIR)
    run.move(0, DEATH, REPAIR + 2)
    first_bank = run.bank()
    await run.commit_after_sync(CHANGE, lane_enable=without(first_bank.lane_enable, 0),
                                failover_en=0)
    await run.commit(first_bank, ENABLE_AGAIN)
    await finished(run)

    # a latch kept through the epoch without failover would read the standby spare
    first, last = check_clean(run)
    assert last >= ENABLE_AGAIN + 2 * TARGET_COST, last
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, ENABLE_AGAIN), passed=False, spare=False)
    expect(run, 0, range(ENABLE_AGAIN, last), passed=True, spare=False)
    for point in POINTS:
        assert not degraded_at(run, point, first, last), point
        assert run.release(point, CHANGE).bank.failover_en == 0, point
    check_latches(run, [(DEATH, 0, point) for point in POINTS])
    assert drops_of(run, 0) == sorted(POINTS), run.result.failover.drops
    assert run.failover_counts[plan.remap[0]] == 1, run.failover_counts


@cocotb.test()
async def failover_off_drops_latch(dut):
    """A latch dropped in an epoch with FAILOVER_EN clear, then set and counted again."""
    seed = seed_of(MODULE, "failover_off_drops_latch")
    lane, = pick(seed, 0, 16)
    plan = failover_plan(seed, crossings=TWO_COMMITS, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(lane, DEATH)
    run.move(lane, DEATH)
    first_bank = run.bank()
    await run.commit_after_sync(CHANGE, failover_en=0)
    await run.commit(first_bank, ENABLE_AGAIN)
    await finished(run)

    # the epoch without failover reads the dead primary, then the free spare is taken again
    first, last = check_clean(run)
    assert last >= ENABLE_AGAIN + 2 * TARGET_COST, last
    holders = users(lane, plan.mode)
    expect(run, lane, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, lane, range(CHANGE, ENABLE_AGAIN), passed=False, spare=False)
    expect(run, lane, range(ENABLE_AGAIN, last), passed=True, spare=True)
    for point in POINTS:
        lost = list(range(CHANGE, ENABLE_AGAIN)) if point in holders else []
        assert degraded_at(run, point, first, last) == lost, point
    check_latches(run, [(crossing, lane, point) for point in holders
                        for crossing in (DEATH, ENABLE_AGAIN)])
    assert drops_of(run, lane) == sorted(holders), run.result.failover.drops
    assert run.failover_counts[plan.remap[lane]] == 2, run.failover_counts


async def off_then_on(dut, name: str, repaired: int, moved: int, **off):
    """``repaired`` latched, failover off while it goes back to its primary and ``moved`` takes
    the spare, then failover on again with REMAP and SPARE unchanged."""
    plan = failover_plan(seed_of(MODULE, name), crossings=ENABLE_AGAIN + 24, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(repaired, DEATH, REPAIR)
    run.move(repaired, DEATH, REPAIR)
    run.kill(moved, SECOND_DEATH)
    run.move(moved, SECOND_DEATH)
    first_bank = run.bank()
    second = await run.commit_after_sync(CHANGE, **off)
    await run.commit(first_bank, ENABLE_AGAIN)
    await finished(run)

    first, last = check_clean(run)
    assert last >= ENABLE_AGAIN + 2 * TARGET_COST, last
    assert second.remap == first_bank.remap and second.spare_lane == first_bank.spare_lane
    for point in POINTS:
        rel = run.release(point, CHANGE)
        assert not (rel.bank.failover_en and rel.bank.spare_en), point
        rel = run.release(point, ENABLE_AGAIN)
        assert rel.bank.failover_en and rel.bank.spare_en, point

    # the repaired lane reads its primary once locked, the moved lane the spare from the enable
    back = REPAIR + LOCK_FRAMES
    expect(run, repaired, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, repaired, range(CHANGE, back), passed=False, spare=False)
    expect(run, repaired, range(back, last), passed=True, spare=False)
    expect(run, moved, range(first, SECOND_DEATH), passed=True, spare=False)
    expect(run, moved, range(SECOND_DEATH, ENABLE_AGAIN), passed=False, spare=False)
    check_takeover(run, moved, ENABLE_AGAIN, last)

    # a standby spare costs the moved lane nothing once failover is on
    for point in POINTS:
        lost = set()
        if point in users(repaired, plan.mode):
            lost.update(range(CHANGE, back))
        if point in users(moved, plan.mode):
            lost.update(range(SECOND_DEATH, ENABLE_AGAIN))
        assert degraded_at(run, point, first, last) == sorted(lost), point

    check_latches(run, [(DEATH, repaired, point) for point in users(repaired, plan.mode)]
                  + [(ENABLE_AGAIN, moved, point) for point in users(moved, plan.mode)])
    assert drops_of(run, repaired) == sorted(users(repaired, plan.mode)), \
        run.result.failover.drops
    assert drops_of(run, moved) == [], run.result.failover.drops
    assert run.failover_counts[plan.remap[repaired]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[moved]] == 1, run.failover_counts
    assert sum(run.failover_counts) == 2, run.failover_counts


@cocotb.test()
async def failover_off_then_on(dut):
    """FAILOVER_EN cleared while A of 1 to 7 is latched, set again after B of 8 to 15 moved."""
    seed = seed_of(MODULE, "failover_off_then_on")
    await off_then_on(dut, "failover_off_then_on", pick(seed, 1, 8)[0],
                      pick(seed + 1, 8, 16)[0], failover_en=0)


@cocotb.test()
async def spare_off_then_on(dut):
    """SPARE_EN cleared while lane 0 is latched at all three points, set again after B moved."""
    seed = seed_of(MODULE, "spare_off_then_on")
    await off_then_on(dut, "spare_off_then_on", 0, pick(seed, 8, 16)[0], spare_en=0)


@cocotb.test()
async def live_lane_keeps_latch(dut):
    """Preshower lane 18 latched, another lane disabled, then HCAL mode, which still uses 18."""
    seed = seed_of(MODULE, "live_lane_keeps_latch")
    latched = 18
    other, = pick(seed, 1, 16)
    plan = failover_plan(seed, crossings=HCAL_AGAIN + 20, spare_idle=True)
    run = ModeChangeRun(dut, plan, [(HCAL_AGAIN, Mode.HCAL)])
    assert latched in used_lanes(Mode.HCAL)
    run.kill(latched, DEATH)
    run.move(latched, DEATH)
    first_bank = run.bank()
    second = await run.commit_after_sync(CHANGE,
                                         lane_enable=without(first_bank.lane_enable, other))
    hcal = sum(1 << lane for lane in used_lanes(Mode.HCAL))
    third = run.bank()
    third.chip_mode = Mode.HCAL
    third.lane_enable = without(hcal, other)
    await run.commit(third, HCAL_AGAIN)
    await finished(run)

    # neither the enables of other lanes nor the chip mode move the spare or lane 18
    first, last = check_clean(run)
    assert last >= HCAL_AGAIN + 2 * TARGET_COST, last
    assert second.lane_enable != first_bank.lane_enable
    expect(run, latched, range(DEATH, last), passed=True, spare=True)
    expect(run, other, range(CHANGE, last), passed=False, spare=False)
    for point in POINTS:
        assert not degraded_at(run, point, first, last), point
    assert run.release("main", HCAL_AGAIN).bank.chip_mode == Mode.HCAL
    check_latches(run, [(DEATH, latched, "main")])
    assert not run.result.failover.drops, run.result.failover.drops
    assert run.failover_counts[plan.remap[latched]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def reset_frees_spare(dut):
    """Lane A latched when rst_n is asserted, then lane B fails onto the standby spare."""
    seed = seed_of(MODULE, "reset_frees_spare")
    latched, = pick(seed, 0, 8)
    failed, = pick(seed + 1, 8, 16)
    before = FailoverRun(dut, failover_plan(seed, crossings=DEATH + 16, spare_idle=True))
    before.kill(latched, DEATH)
    before.move(latched, DEATH)
    await before.start()
    await before.sync()
    await finished(before)
    _, held = checked_range(before)
    assert held > DEATH, held
    expect(before, latched, range(DEATH, held), passed=True, spare=True)

    # the same seed gives the same REMAP, so A comes back on its own primary
    plan = failover_plan(seed, crossings=DEATH + 24, spare_idle=True)
    run = FailoverRun(dut, plan, before.env)
    run.kill(failed, DEATH)
    run.move(failed, DEATH)
    await run.start_after(before)
    await run.sync()
    await finished(run)

    first, last = checked_range(run)
    assert last >= DEATH + 2 * TARGET_COST, last
    errors, degraded = run.silent_errors(first, last)
    assert not errors and not degraded, (errors[:8], degraded)
    expect(run, latched, range(first, last), passed=True, spare=False)
    expect(run, failed, range(DEATH, last), passed=True, spare=True)
    check_latches(run, [(DEATH, failed, point) for point in users(failed, plan.mode)])
    assert run.failover_counts[plan.remap[latched]] == 0, run.failover_counts
    assert run.failover_counts[plan.remap[failed]] == 1, run.failover_counts


# ----------------------------------------------------------------------------
# BCR error in the first evaluation of a new epoch
# ----------------------------------------------------------------------------
async def spare_move_cancelled(dut, case: str, point: str):
    """SPARE leaves latched lane 0 for a lane carrying lane 9, and a BCR error cancels
    ``point``'s first evaluation of the new epoch, which must then drop at its next one."""
    seed = seed_of(MODULE, case)
    plan = latch_plan(seed, Mode.HCAL)
    run = FailoverRun(dut, plan)
    other = second_spare(run, HCAL_UNUSED)
    run.kill(0, DEATH, CHANGE - 2)
    run.move(0, DEATH, CHANGE + 2)
    run.kill(9, DEATH + 6)
    run.move(9, CHANGE - 2, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(CHANGE, spare_lane=other)
    effect = evaluation_cycle(run, point, CHANGE)
    await run.restart_at(effect)
    await run.env.until(effect + PHASES * (BCR_WINDOW + plan.delay.align + 2 * CLEAN_AFTER))
    await run.finish()
    run.run_model()

    # frames in flight at the restart may be cut or moved
    timeline = run.result.timeline
    restart = run.model_cycle(effect)
    assert timeline.bcr_errors == [restart - BCR_EFFECT], timeline.bcr_errors
    run.skip_windows.append(restart_skip(timeline, timeline.bcr_errors[0]))
    errors = run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    last = len(timeline.phase) - 1
    if run.result.failover.counts(last) != run.failover_counts:
        errors.append(f"CNT_FAILOVER {run.failover_counts}, model "
                      f"{run.result.failover.counts(last)}")
    assert not errors, "\n".join(errors)

    # after the window lane 0 reads its primary and lane 9 the new spare at every user
    starts = schedule_starts(timeline, timeline.bcr_errors[0])
    for name in POINTS:
        later = [rel for rel in run.result.releases[name]
                 if starts[BCR_WINDOW] <= rel.check_cycle < starts[BCR_WINDOW + CLEAN_AFTER]]
        assert len(later) == CLEAN_AFTER, (name, len(later))
        for rel in later:
            assert not rel.degraded, (name, rel.bx)
            assert rel.passed[0] and not rel.spare_used[0], (name, rel.bx)
            if name in users(9, plan.mode):
                assert rel.passed[9] and rel.spare_used[9], (name, rel.bx)
                assert rel.bank.spare_lane == other, (name, rel.bx)

    # the cancelled point drops and latches only after the restart
    drops = [cycle for name, cycle, lane in run.result.failover.drops
             if name == point and lane == 0]
    sets = [cycle for name, cycle, lane, _ in run.result.failover.events
            if name == point and lane == 9]
    assert len(drops) == 1 and drops[0] > restart, (drops, restart)
    assert len(sets) == 1 and sets[0] > restart, (sets, restart)
    assert run.failover_counts[plan.remap[0]] == 1, run.failover_counts
    assert run.failover_counts[plan.remap[9]] == 1, run.failover_counts


@cocotb.test()
async def spare_move_cancelled_main(dut):
    """The main point's first evaluation under the new SPARE is cancelled by a BCR error."""
    await spare_move_cancelled(dut, "spare_move_cancelled_main", "main")


@cocotb.test()
async def spare_move_cancelled_down(dut):
    """The down point's first evaluation under the new SPARE is cancelled by a BCR error."""
    await spare_move_cancelled(dut, "spare_move_cancelled_down", "down")


# ----------------------------------------------------------------------------
# Model rule
# ----------------------------------------------------------------------------
def test_model_drops_with_failover_off():
    """Either enable clear drops every latch of the point that evaluates under it."""
    failover = Failover()
    enable = sum(1 << lane for lane in used_lanes(Mode.ECAL))
    on = BankConfig(lane_enable=enable, failover_en=1, spare_en=1)
    drops = []
    for cycle, off in ((100, replace(on, failover_en=0)), (200, replace(on, spare_en=0))):
        evaluate(failover, "main", cycle, on, 5)
        evaluate(failover, "down", cycle + 1, on, 5)
        assert evaluate(failover, "main", cycle + 10, on)[5]
        assert evaluate(failover, "down", cycle + 11, on)[5]
        assert not any(evaluate(failover, "main", cycle + 20, off))
        assert not any(evaluate(failover, "down", cycle + 21, off))
        assert not any(evaluate(failover, "main", cycle + 30, on))
        assert not any(evaluate(failover, "down", cycle + 31, on))
        drops += [("main", cycle + 20, 5), ("down", cycle + 21, 5)]
    assert failover.drops == drops, failover.drops


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "takeover_in_drop_evaluation",
    "takeover_with_tight_delays",
    "points_latch_apart",
    "clear_in_drop_evaluation",
    "latch_drop_latch",
    "halo_column_off_at_wrap",
    "hcal_maxima_lane_disabled",
    "selector_source_disabled",
    "selector_mode_retires_halo_column",
    "enabled_again_while_dead",
    "disabled_with_failover_off",
    "failover_off_drops_latch",
    "failover_off_then_on",
    "spare_off_then_on",
    "live_lane_keeps_latch",
    "reset_frees_spare",
    "spare_move_cancelled_main",
    "spare_move_cancelled_down",
]
KNOWN = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_failover_drop_probe(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_failover_commit.py : failover latches across REMAP and SPARE commits
# ============================================================================
from dataclasses import replace
from typing import List, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, hcal
from model.config import BankConfig
from model.frames import Mode
from model.lanepath import Failover
from tb.cases import seed_of
from test_failover import (DEATH, SPARE, FailoverRun, checked_range, failover_plan, finished,
                           used_lanes)

CHANGE      = DEATH + 24
CROSSINGS   = 64
POINTS      = ("left", "down", "main")
HCAL_UNUSED = 22

# The HCAL commit tests write match LUT rows under traffic, so they commit later.
LUT_CHANGE    = CHANGE + 12
LUT_CROSSINGS = CROSSINGS + 12
NEAR_CHANGE   = 6
SHARED_ROWS   = 6


def users(logical: int, mode: int) -> List[str]:
    """Read points whose data use ``logical``."""
    points = ["main"]
    if mode != Mode.SELECTOR and (logical < 16 or logical == 17):
        points.append("down")
    if mode != Mode.SELECTOR and logical == 0:
        points.append("left")
    return points


def lookups(run: FailoverRun, crossing: int, bank: BankConfig) -> List[Tuple[int, int, int]]:
    """(slot, row, bit) of every match LUT read that can add ECAL energy in ``crossing``."""
    lanes = run.ideal(crossing, bank)
    words = cluster.crossing_result(lanes, replace(bank, hcal_lut=empty_lut())).max_words
    ecal = hcal.ecal_maxima(lanes)
    found = []
    for block, word in enumerate(words):
        address = (word >> 10) & 0x3F
        if word & 0x3FF == 0:
            continue
        for slot in range(hcal.SLOTS):
            entry = hcal.route_entry(bank, block, address, slot)
            if entry is not None and ecal[entry].et > 0:
                found.append((slot, hcal.lut_row(address, ecal[entry].address),
                              ecal[entry].address & 0x1F))
    return found


def empty_lut() -> List[List[int]]:
    return [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]


def hcal_run(dut, seed: int) -> FailoverRun:
    """HCAL mode with empty routing and match LUT."""
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=CROSSINGS, spare_idle=True)
    plan.route = [[None] * hcal.SLOTS for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    plan.hcal_lut = empty_lut()
    assert HCAL_UNUSED not in used_lanes(Mode.HCAL)
    return FailoverRun(dut, plan)


def hcal_lut_run(dut, seed: int, change: int) -> Tuple[FailoverRun, List[List[int]]]:
    """HCAL mode with match LUTs that tell the banks apart. Returns the run and the second LUT.

    Slot 0 of every block quadrant is routed. Each crossing within NEAR_CHANGE of the commit
    at ``change`` gets a row read by it that only one bank sets, so a crossing computed under
    the other bank adds or drops an ECAL maximum. Later crossings get rows that both banks
    hold alike, which the second bank must be written with as well.
    """
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=LUT_CROSSINGS, spare_idle=True)
    rng = np.random.default_rng(seed)
    plan.route = [[int(rng.integers(0, hcal.ECAL_MAXIMA)), None, None, None]
                  for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    plan.hcal_lut = empty_lut()
    assert HCAL_UNUSED not in used_lanes(Mode.HCAL)
    run = FailoverRun(dut, plan)

    # images in the order the senders first take them
    for crossing in range(plan.pool):
        run.payloads(crossing)

    bank = run.bank()
    second = empty_lut()
    near = sorted(range(change - NEAR_CHANGE, change + NEAR_CHANGE),
                  key=lambda crossing: abs(crossing - change + 0.5))
    later = range(change + NEAR_CHANGE, checked_range(run)[1])
    used, shared = set(), 0
    for index, crossing in enumerate(near + list(later)):
        fresh = [read for read in lookups(run, crossing, bank) if read[:2] not in used]
        if not fresh or (crossing in later and shared == SHARED_ROWS):
            continue
        slot, row, bit = fresh[0]
        used.add((slot, row))
        value = int(rng.integers(0, 1 << 32)) | 1 << bit
        if crossing in later:
            plan.hcal_lut[slot][row] = second[slot][row] = value
            shared += 1
        elif index % 2:
            plan.hcal_lut[slot][row] = value
        else:
            second[slot][row] = value
    return run, second


def banks_apart(run: FailoverRun, second: BankConfig, change: int) -> List[str]:
    """Crossings near the commit whose maxima do not depend on the bank, and shared rows unread."""
    first = run.bank()
    errors = []
    for crossing in range(change - NEAR_CHANGE, change + NEAR_CHANGE):
        lanes = run.ideal(crossing, first)
        if (cluster.crossing_result(lanes, first).max_words
                == cluster.crossing_result(lanes, second).max_words):
            errors.append(f"crossing {crossing} reads the same under both banks")

    # rows that both banks hold matter after the commit
    alike = [[row if row == other else 0 for row, other in zip(rows, others)]
             for rows, others in zip(first.hcal_lut, second.hcal_lut)]
    without = replace(second, hcal_lut=[[row ^ same for row, same in zip(rows, sames)]
                                        for rows, sames in zip(second.hcal_lut, alike)])
    if not any(cluster.crossing_result(run.ideal(crossing, second), second).max_words
               != cluster.crossing_result(run.ideal(crossing, second), without).max_words
               for crossing in range(change, checked_range(run)[1])):
        errors.append("no crossing after the commit reads a row that both banks hold")
    return errors


def check_clean(run: FailoverRun, change: int = CHANGE):
    """No frame is wrong without its degraded bit."""
    first, last = checked_range(run)
    assert last > change + 8, (first, last)
    errors, _ = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    return first, last


def expect(run: FailoverRun, logical: int, crossings, passed: bool, spare: bool):
    """Release of ``logical`` at every point that uses it."""
    for point in users(logical, run.plan.mode):
        for crossing in crossings:
            rel = run.release(point, crossing)
            assert rel.passed[logical] == passed, (logical, point, crossing, "passed")
            assert rel.spare_used[logical] == spare, (logical, point, crossing, "spare")


# ----------------------------------------------------------------------------
# SPARE changed by a commit
# ----------------------------------------------------------------------------
@cocotb.test()
async def spare_moved_away(dut):
    """SPARE leaves latched lane 0 for a lane that carries lane 9, which latches at the commit."""
    change = LUT_CHANGE
    run, lut = hcal_lut_run(dut, seed_of("test_failover_commit", "spare_moved_away"),
                            change)
    plan = run.plan
    other = plan.remap[HCAL_UNUSED]
    run.kill(0, DEATH)
    run.kill(9, DEATH)
    run.move(0, DEATH, change + 2)
    run.move(9, change - 2, physical=other)
    run.standby.add(other)
    second = await run.commit_after_sync(change, spare_lane=other, hcal_lut=lut)
    await finished(run)
    errors = banks_apart(run, second, change)
    assert not errors, "\n".join(errors)

    first, last = check_clean(run, change)
    expect(run, 0, range(DEATH, change), passed=True, spare=True)
    expect(run, 0, range(change, last), passed=False, spare=False)
    expect(run, 9, range(DEATH, change), passed=False, spare=False)
    expect(run, 9, range(change, last), passed=True, spare=True)
    # the left point uses lane 0 alone, so it reads clean crossings until the commit
    for point in POINTS:
        for crossing in range(DEATH, last):
            rel = run.release(point, crossing)
            assert rel.degraded == (point != "left" or crossing >= change), (point, crossing)
            assert rel.bank.spare_lane == (other if crossing >= change else SPARE)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[9]] == 1


@cocotb.test()
async def spare_brought_to_failed_lane(dut):
    """SPARE moves from latched lane 0, whose primary is back, to a lane carrying failed lane 5."""
    change = LUT_CHANGE
    run, lut = hcal_lut_run(dut, seed_of("test_failover_commit", "spare_brought_to_failed_lane"),
                            change)
    plan = run.plan
    other = plan.remap[HCAL_UNUSED]
    failed = DEATH + 6
    run.kill(0, DEATH, change - 2)
    run.move(0, DEATH, change + 2)
    run.kill(5, failed)
    run.move(5, change - 2, physical=other)
    run.standby.add(other)
    second = await run.commit_after_sync(change, spare_lane=other, hcal_lut=lut)
    await finished(run)
    errors = banks_apart(run, second, change)
    assert not errors, "\n".join(errors)

    # no FAILOVER_CLEAR is written: the commit alone returns lane 0 and frees the latch
    first, last = check_clean(run, change)
    expect(run, 0, range(DEATH, change), passed=True, spare=True)
    expect(run, 0, range(change, last), passed=True, spare=False)
    expect(run, 5, range(failed, change), passed=False, spare=False)
    expect(run, 5, range(change, last), passed=True, spare=True)
    for point in POINTS:
        for crossing in range(first, last):
            rel = run.release(point, crossing)
            wanted = point in users(5, plan.mode) and failed <= crossing < change
            assert rel.degraded == wanted, (point, crossing)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[5]] == 1


# ----------------------------------------------------------------------------
# REMAP changed by a commit
# ----------------------------------------------------------------------------
@cocotb.test()
async def remap_moves_lane_away(dut):
    """REMAP gives latched lane 0 a new primary, and the freed spare takes lane 9 later."""
    change = LUT_CHANGE
    run, lut = hcal_lut_run(dut, seed_of("test_failover_commit", "remap_moves_lane_away"),
                            change)
    plan = run.plan
    spare_for_0 = plan.remap[HCAL_UNUSED]
    later = change + 4
    run.kill(0, DEATH)
    run.move(0, DEATH, change + 2)
    run.move(0, change - 2, physical=spare_for_0)
    run.standby.add(spare_for_0)
    run.kill(9, later)
    run.move(9, later)
    moved = {0: spare_for_0, HCAL_UNUSED: plan.remap[0]}
    second = await run.commit_after_sync(change, remap=moved, hcal_lut=lut)
    await finished(run)
    errors = banks_apart(run, second, change)
    assert not errors, "\n".join(errors)

    first, last = check_clean(run, change)
    assert last > later + 4, last
    expect(run, 0, range(DEATH, change), passed=True, spare=True)
    expect(run, 0, range(change, last), passed=True, spare=False)
    expect(run, 9, range(later, last), passed=True, spare=True)
    for point in POINTS:
        for crossing in range(first, last):
            assert not run.release(point, crossing).degraded, (point, crossing)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[9]] == 1


@cocotb.test()
async def remap_brings_spare(dut):
    """ECAL mode: REMAP makes the spare lane the primary of latched lane 0, SPARE its dead link."""
    plan = failover_plan(seed_of("test_failover_commit", "remap_brings_spare"), crossings=CROSSINGS,
                         spare_idle=True)
    run = FailoverRun(dut, plan)
    dead = plan.remap[0]
    run.kill(0, DEATH)
    run.move(0, DEATH)
    await run.commit_after_sync(CHANGE, remap={0: SPARE, SPARE: dead}, spare_lane=dead)
    await finished(run)

    # the old latch would now read the dead link named by the new SPARE
    first, last = check_clean(run)
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, last), passed=True, spare=False)
    for point in POINTS:
        for crossing in range(first, last):
            assert not run.release(point, crossing).degraded, (point, crossing)
    assert run.failover_counts[dead] == 1
    assert run.failover_counts[SPARE] == 0


# ----------------------------------------------------------------------------
# Model rule
# ----------------------------------------------------------------------------
def test_model_drop_rule():
    """A live lane's latch drops only when a bank moves its primary or the spare."""
    failover = Failover()
    enable = sum(1 << lane for lane in used_lanes(Mode.ECAL))
    first = BankConfig(lane_enable=enable, failover_en=1, spare_en=1)
    same = BankConfig(lane_enable=enable, failover_en=1, spare_en=1, pid_lut=[1] * 256)
    other_lane = BankConfig(lane_enable=enable, failover_en=1, spare_en=1)
    other_lane.remap[4], other_lane.remap[23] = 23, 4
    moved = BankConfig(lane_enable=enable, failover_en=1, spare_en=1)
    moved.remap[3], moved.remap[22] = 22, 3
    spare = BankConfig(lane_enable=enable, failover_en=1, spare_en=1, spare_lane=21)

    def evaluate(cycle, bank, new_lane=None):
        seen = list(failover.begin("main", cycle, bank))
        if new_lane is not None:
            failover.latched["main"][new_lane] = True
        failover.end("main", new_lane)
        return seen

    evaluate(10, first, 3)
    assert evaluate(20, same)[3]
    assert evaluate(30, other_lane)[3]
    assert not any(evaluate(40, moved))
    evaluate(50, moved, 3)
    assert evaluate(60, moved)[3]
    assert not any(evaluate(70, spare))
    assert [lane for _, _, lane in failover.drops] == [3, 3]


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "spare_moved_away",
    "spare_brought_to_failed_lane",
    "remap_moves_lane_away",
    "remap_brings_spare",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_failover_commit(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

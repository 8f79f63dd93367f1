# ============================================================================
# test_failover_commit.py : failover latches across REMAP and SPARE commits
# ============================================================================
from typing import List

import cocotb
import pytest

import sim
from model import hcal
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


def users(logical: int, mode: int) -> List[str]:
    """Read points whose data use ``logical``."""
    points = ["main"]
    if mode != Mode.SELECTOR and (logical < 16 or logical == 17):
        points.append("down")
    if mode != Mode.SELECTOR and logical == 0:
        points.append("left")
    return points


def hcal_run(dut, seed: int) -> FailoverRun:
    """HCAL mode with empty routing, so logical lane 22 leaves a physical lane free."""
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=CROSSINGS, spare_idle=True)
    plan.route = [[None] * hcal.SLOTS for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    plan.hcal_lut = [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]
    assert HCAL_UNUSED not in used_lanes(Mode.HCAL)
    return FailoverRun(dut, plan)


def check_clean(run: FailoverRun):
    """No frame is wrong without its degraded bit."""
    first, last = checked_range(run)
    assert last > CHANGE + 8, (first, last)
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
    run = hcal_run(dut, seed_of("test_failover_commit", "spare_moved_away"))
    plan = run.plan
    other = plan.remap[HCAL_UNUSED]
    run.kill(0, DEATH)
    run.kill(9, DEATH)
    run.move(0, DEATH, CHANGE + 2)
    run.move(9, CHANGE - 2, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(CHANGE, spare_lane=other)
    await finished(run)

    first, last = check_clean(run)
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, last), passed=False, spare=False)
    expect(run, 9, range(DEATH, CHANGE), passed=False, spare=False)
    expect(run, 9, range(CHANGE, last), passed=True, spare=True)
    # the left point uses lane 0 alone, so it reads clean crossings until the commit
    for point in POINTS:
        for crossing in range(DEATH, last):
            rel = run.release(point, crossing)
            assert rel.degraded == (point != "left" or crossing >= CHANGE), (point, crossing)
            assert rel.bank.spare_lane == (other if crossing >= CHANGE else SPARE)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[9]] == 1


@cocotb.test()
async def spare_brought_to_failed_lane(dut):
    """SPARE moves from latched lane 0, whose primary is back, to a lane carrying failed lane 5."""
    run = hcal_run(dut, seed_of("test_failover_commit", "spare_brought_to_failed_lane"))
    plan = run.plan
    other = plan.remap[HCAL_UNUSED]
    failed = DEATH + 6
    run.kill(0, DEATH, CHANGE - 2)
    run.move(0, DEATH, CHANGE + 2)
    run.kill(5, failed)
    run.move(5, CHANGE - 2, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(CHANGE, spare_lane=other)
    await finished(run)

    # no FAILOVER_CLEAR is written: the commit alone returns lane 0 and frees the latch
    first, last = check_clean(run)
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, last), passed=True, spare=False)
    expect(run, 5, range(failed, CHANGE), passed=False, spare=False)
    expect(run, 5, range(CHANGE, last), passed=True, spare=True)
    for point in POINTS:
        for crossing in range(first, last):
            rel = run.release(point, crossing)
            wanted = point in users(5, plan.mode) and failed <= crossing < CHANGE
            assert rel.degraded == wanted, (point, crossing)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[5]] == 1


# ----------------------------------------------------------------------------
# REMAP changed by a commit
# ----------------------------------------------------------------------------
@cocotb.test()
async def remap_moves_lane_away(dut):
    """REMAP gives latched lane 0 a new primary, and the freed spare takes lane 9 later."""
    run = hcal_run(dut, seed_of("test_failover_commit", "remap_moves_lane_away"))
    plan = run.plan
    spare_for_0 = plan.remap[HCAL_UNUSED]
    later = CHANGE + 4
    run.kill(0, DEATH)
    run.move(0, DEATH, CHANGE + 2)
    run.move(0, CHANGE - 2, physical=spare_for_0)
    run.standby.add(spare_for_0)
    run.kill(9, later)
    run.move(9, later)
    await run.commit_after_sync(CHANGE, remap={0: spare_for_0, HCAL_UNUSED: plan.remap[0]})
    await finished(run)

    first, last = check_clean(run)
    assert last > later + 4, last
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, last), passed=True, spare=False)
    expect(run, 9, range(later, last), passed=True, spare=True)
    for point in POINTS:
        for crossing in range(first, last):
            assert not run.release(point, crossing).degraded, (point, crossing)
    assert run.failover_counts[plan.remap[0]] == 1
    assert run.failover_counts[plan.remap[9]] == 1


@cocotb.test()
async def remap_brings_spare(dut):
    """ECAL mode: REMAP makes the spare lane the primary of latched lane 0, SPARE its dead link."""
    plan = failover_plan(seed_of("test_failover_commit", "remap_brings_spare"), crossings=CROSSINGS, spare_idle=True)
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
    """Only a bank that moves the latched lane's primary or the spare drops the latch."""
    failover = Failover()
    first = BankConfig()
    same = BankConfig(pid_lut=[1] * 256)
    other_lane = BankConfig()
    other_lane.remap[4], other_lane.remap[23] = 23, 4
    moved = BankConfig()
    moved.remap[3], moved.remap[22] = 22, 3
    spare = BankConfig(spare_lane=21)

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

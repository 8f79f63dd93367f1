# ============================================================================
# test_failover_more.py : failover clears, commits and BCR errors
# ============================================================================
from typing import List, Tuple

import cocotb
import pytest

import sim
from model import frames, selector
from model.frames import FrameType, Mode, OutLane
from model.lanepath import BCR_EFFECT, CHECK_OFFSET, CONFIRM, OUT_AFTER_CHECK, PHASES
from tb.cases import seed_of
from tb.env import Delay
from test_failover import (DEATH, SPARE, TARGET_COST, FailoverRun, HcalCommitRun, checked_range,
                           failover_plan, finished, hcal_commit_tables, used_lanes)
from test_failover_commit import (CHANGE, CROSSINGS, HCAL_UNUSED, POINTS, check_clean, expect,
                                  users)
from test_lane_path import restart_flags, restart_skip, schedule_starts

BCR_WINDOW      = 32
SELECTOR_UNUSED = 16


# ----------------------------------------------------------------------------
# Evaluation cycles and latch events
# ----------------------------------------------------------------------------
def read_delay(run: FailoverRun, point: str) -> int:
    delay = run.plan.delay
    return {"left": delay.h_left, "down": delay.h_down, "main": delay.align}[point]


def evaluation_cycle(run: FailoverRun, point: str, crossing: int) -> int:
    """Environment cycle in which ``point`` evaluates ``crossing``."""
    return run.schedule_cycle(crossing + read_delay(run, point)) + CHECK_OFFSET[point] + 1


def next_read(run: FailoverRun, point: str, cycle: int) -> int:
    """Crossing of the first evaluation of ``point`` after ``cycle``."""
    first = run.schedule_cycle(0) + CHECK_OFFSET[point] + 1
    return (cycle - first) // PHASES + 1 - read_delay(run, point)


def latch_events(run: FailoverRun, point: str) -> List[Tuple[int, int]]:
    """(crossing, logical lane) of every latch set at ``point``, in order."""
    first = run.schedule_cycle(0) + CHECK_OFFSET[point] + 1
    events = []
    for name, cycle, lane, _ in run.result.failover.events:
        if name == point:
            schedule, rest = divmod(run.env_cycle(cycle) - first, PHASES)
            assert rest == 0, (point, cycle)
            events.append((schedule - read_delay(run, point), lane))
    return events


def second_spare(run: FailoverRun, logical: int) -> int:
    """The unused physical lane of ``logical``, with the latency of the spare link.

    The read delays are set for the spare, so a lane with a longer latency would
    reach the left point too late.
    """
    physical = run.plan.remap[logical]
    run.plan.latencies[physical] = run.plan.latencies[SPARE]
    return physical


def widen_align(run: FailoverRun, gap: int):
    """ALIGN at least ``gap`` crossings above H_DOWN, so main still reads old crossings."""
    delay = run.plan.delay
    run.plan.delay = Delay(h_left=delay.h_left, h_down=delay.h_down,
                           align=max(delay.align, delay.h_down + gap), phase=delay.phase)


def hcal_run(dut, seed: int) -> HcalCommitRun:
    """HCAL mode with full random ROUTE and match LUT in the first bank."""
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=CROSSINGS, spare_idle=True)
    assert HCAL_UNUSED not in used_lanes(Mode.HCAL)
    return HcalCommitRun(dut, plan)


def check_no_degraded(run: FailoverRun):
    first, last = check_clean(run)
    for point in POINTS:
        for crossing in range(first, last):
            assert not run.release(point, crossing).degraded, (point, crossing)
    return first, last


# ----------------------------------------------------------------------------
# FAILOVER_CLEAR in an evaluation that drops a latch
# ----------------------------------------------------------------------------
async def clear_at_spare_move(dut, point: str):
    """SPARE moves to a lane carrying latched lane 0, FAILOVER_CLEAR in ``point``'s drop."""
    run = hcal_run(dut, seed_of("test_failover_more", f"clear_meets_drop_{point}"))
    widen_align(run, 3)
    plan = run.plan
    other = second_spare(run, HCAL_UNUSED)
    tables = hcal_commit_tables(run, CHANGE)
    run.kill(0, DEATH)
    run.move(0, DEATH, CHANGE + 2)
    run.move(0, CHANGE - 2, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(CHANGE, spare_lane=other, **tables)
    clear = evaluation_cycle(run, point, CHANGE)
    await run.failover_clear_at(clear)
    await finished(run)

    # every crossing is read from the spare of its own bank
    first, last = check_no_degraded(run)
    expect(run, 0, range(DEATH, last), passed=True, spare=True)
    for crossing in range(DEATH, last):
        spare = other if crossing >= CHANGE else SPARE
        assert run.release("main", crossing).bank.spare_lane == spare, crossing

    # the latch that the drop evaluation sets survives the clear, every other latch is set again
    for name in POINTS:
        if name == point:
            wanted = [DEATH, CHANGE]
        else:
            again = next_read(run, name, clear)
            wanted = sorted({DEATH, CHANGE, again})
        assert latch_events(run, name) == [(crossing, 0) for crossing in wanted], name
    # a clear at a halo point makes main latch an old crossing on the old spare first
    main_sets = 2 if point == "main" else 3
    assert len(latch_events(run, "main")) == main_sets
    assert run.failover_counts[plan.remap[0]] == main_sets, run.failover_counts


@cocotb.test()
async def clear_meets_drop_main(dut):
    """FAILOVER_CLEAR in the main point's first evaluation under a new SPARE."""
    await clear_at_spare_move(dut, "main")


@cocotb.test()
async def clear_meets_drop_left(dut):
    """FAILOVER_CLEAR in the left point's first evaluation under a new SPARE."""
    await clear_at_spare_move(dut, "left")


@cocotb.test()
async def clear_meets_drop_down(dut):
    """REMAP moves latched lane 0, the freed spare takes lane 9 in the down point's cleared drop."""
    run = hcal_run(dut, seed_of("test_failover_more", "clear_meets_drop_down"))
    widen_align(run, 3)
    plan = run.plan
    other = second_spare(run, HCAL_UNUSED)
    tables = hcal_commit_tables(run, CHANGE)
    run.kill(0, DEATH)
    run.move(0, DEATH, CHANGE)
    run.move(0, CHANGE - 2, physical=other)
    run.standby.add(other)
    run.kill(9, CHANGE)
    run.move(9, CHANGE)
    await run.commit_after_sync(CHANGE, remap={0: other, HCAL_UNUSED: plan.remap[0]}, **tables)
    clear = evaluation_cycle(run, "down", CHANGE)
    await run.failover_clear_at(clear)
    await finished(run)

    first, last = check_no_degraded(run)
    expect(run, 0, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 0, range(CHANGE, last), passed=True, spare=False)
    expect(run, 9, range(first, CHANGE), passed=True, spare=False)
    expect(run, 9, range(CHANGE, last), passed=True, spare=True)

    # the left point does not use lane 9, and main reads old crossings until its own drop
    again = next_read(run, "main", clear)
    assert again < CHANGE, again
    relatch = [(again, 0)]
    assert latch_events(run, "left") == [(DEATH, 0)]
    assert latch_events(run, "down") == [(DEATH, 0), (CHANGE, 9)]
    assert latch_events(run, "main") == [(DEATH, 0)] + relatch + [(CHANGE, 9)]
    assert run.failover_counts[plan.remap[0]] == 1 + len(relatch)
    assert run.failover_counts[plan.remap[9]] == 1


# ----------------------------------------------------------------------------
# Drop in selector mode
# ----------------------------------------------------------------------------
def selector_errors(run: FailoverRun, first: int, last: int) -> Tuple[List[str], List[int]]:
    """Candidate frames that are neither degraded nor right, and the degraded crossings."""
    errors, degraded = [], []
    for crossing in range(first, last):
        rel = run.release("main", crossing)
        ideal = selector.crossing_result(run.ideal(crossing, rel.bank), rel.bank, rel.bx)
        header = rel.check_cycle + OUT_AFTER_CHECK["main"]
        for lane, payload in ((OutLane.MAXIMA, ideal.max_words),
                              (OutLane.CANDIDATES, ideal.cand_words)):
            words, present = run.out_words(lane, header)
            parsed = frames.parse_frame(words)
            assert all(present) and parsed.ok, (crossing, lane)
            assert parsed.frame.ftype == FrameType.CANDIDATES, (crossing, lane)
            if parsed.frame.degraded:
                degraded.append(crossing)
            elif parsed.frame.payload != list(payload):
                errors.append(f"crossing {crossing}: {lane.name} wrong and not degraded")
    return errors, sorted(set(degraded))


@cocotb.test()
async def selector_drop(dut):
    """Selector mode: REMAP moves latched source lane 6, the freed spare takes lane 11."""
    seed = seed_of("test_failover_more", "selector_drop")
    plan = failover_plan(seed, mode=Mode.SELECTOR, crossings=64, spare_idle=True,
                         source_kind=1 << 6 | 1 << 11,
                         sel_slots=[(20, 0, 4), (20, 1, 4), (0, 2, 4)])
    run = FailoverRun(dut, plan)
    other = plan.remap[SELECTOR_UNUSED]
    later = CHANGE + 4
    run.kill(6, DEATH)
    run.move(6, DEATH, CHANGE)
    run.move(6, CHANGE - 2, physical=other)
    run.standby.add(other)
    run.kill(11, later)
    run.move(11, later)
    second = await run.commit_after_sync(CHANGE, remap={6: other, SELECTOR_UNUSED: plan.remap[6]},
                                         sel_slots=[(40, 0, 3), (10, 1, 4), (5, 2, 2)])
    await finished(run)

    first, last = checked_range(run)
    assert last > later + 4, last
    errors, degraded = selector_errors(run, first, last)
    assert not errors, "\n".join(errors[:8])
    assert not degraded, degraded
    expect(run, 6, range(DEATH, CHANGE), passed=True, spare=True)
    expect(run, 6, range(CHANGE, last), passed=True, spare=False)
    expect(run, 11, range(first, later), passed=True, spare=False)
    expect(run, 11, range(later, last), passed=True, spare=True)
    assert run.release("main", CHANGE).bank.sel_slots == second.sel_slots

    # the halo points evaluate no lane in selector mode
    assert latch_events(run, "main") == [(DEATH, 6), (later, 11)]
    assert not latch_events(run, "left") and not latch_events(run, "down")
    drops = [(name, lane) for name, _, lane in run.result.failover.drops]
    assert drops == [("main", 6)], drops
    assert run.failover_counts[plan.remap[6]] == 1
    assert run.failover_counts[plan.remap[11]] == 1


# ----------------------------------------------------------------------------
# Commits while the spare hunts
# ----------------------------------------------------------------------------
@cocotb.test()
async def commit_while_spare_hunts(dut):
    """A commit fires while the spare still locks: the latch is set in the new epoch, cost 3."""
    seed = seed_of("test_failover_more", "commit_while_spare_hunts")
    plan = failover_plan(seed, crossings=60)
    run = FailoverRun(dut, plan)
    death = DEATH + 16
    change = death + 2
    run.kill(0, death)
    run.move(0, death + 1)
    await run.start()
    await run.sync()
    second = run.bank()
    second.out_lane_id = [(value + 3) % 32 for value in second.out_lane_id]
    second.pid_lut = [(value + 1) % 4 for value in second.pid_lut]
    second.erase = 1
    await run.commit(second, change)
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    assert degraded == [death, death + 1, death + 2], degraded
    assert len(degraded) <= TARGET_COST

    # the spare writes its third frame, which every point takes in the new epoch
    for point in POINTS:
        epoch = run.release(point, change - 1).epoch
        assert run.release(point, change).epoch == (epoch + 1) % 16, point
        assert latch_events(run, point) == [(death + 3, 0)], point
    expect(run, 0, range(death + 3, last), passed=True, spare=True)
    assert not run.result.failover.drops
    assert run.failover_counts[plan.remap[0]] == 1


@cocotb.test()
async def spare_moved_while_hunting(dut):
    """HCAL mode: SPARE leaves a spare in hunt for a standby lane that carries lane 0."""
    run = hcal_run(dut, seed_of("test_failover_more", "spare_moved_while_hunting"))
    plan = run.plan
    other = second_spare(run, HCAL_UNUSED)
    tables = hcal_commit_tables(run, CHANGE)
    run.standby.discard(SPARE)
    death = CHANGE - 3
    run.kill(0, death)
    run.move(0, death + 1)
    run.move(0, death + 1, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(CHANGE, spare_lane=other, **tables)
    await finished(run)

    # the old spare writes its first frame for the commit crossing, which the new bank reads
    first, last = check_clean(run)
    for point in POINTS:
        for crossing in range(first, last):
            rel = run.release(point, crossing)
            lost = point in users(0, plan.mode) and death <= crossing < CHANGE
            assert rel.degraded == lost, (point, crossing)
    expect(run, 0, range(death, CHANGE), passed=False, spare=False)
    expect(run, 0, range(CHANGE, last), passed=True, spare=True)
    for point in POINTS:
        assert latch_events(run, point) == [(CHANGE, 0)], point
    assert not run.result.failover.drops
    assert run.failover_counts[plan.remap[0]] == 1


# ----------------------------------------------------------------------------
# BCR errors in the crossings of a failover
# ----------------------------------------------------------------------------
async def bcr_error_run(run: FailoverRun, bcr_cycle: int, after: int):
    """BCR error in ``bcr_cycle``, traffic for ``after`` more crossings, then the model."""
    await run.bcr(bcr_cycle)
    await run.env.until(bcr_cycle + PHASES * after)
    await run.finish()
    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == 1, timeline.bcr_errors
    error = timeline.bcr_errors[0]
    starts = schedule_starts(timeline, error)

    # frames in flight when the timeline restarts may be cut short or moved
    run.skip_windows.append(restart_skip(timeline, error))
    errors = run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    last = len(timeline.phase) - 1
    if run.result.failover.counts(last) != run.failover_counts:
        errors.append(f"CNT_FAILOVER {run.failover_counts}")
    assert not errors, "\n".join(errors)

    # every read in the window is degraded, and lane 0 reads the spare cleanly after it
    for point in POINTS:
        releases = run.result.releases[point]
        inside = [rel for rel in releases if starts[0] <= rel.check_cycle < starts[BCR_WINDOW]]
        assert len(inside) == BCR_WINDOW and all(rel.degraded for rel in inside), point
        later = [rel for rel in releases
                 if starts[BCR_WINDOW] <= rel.check_cycle < starts[BCR_WINDOW + 8]]
        assert later and all(rel.spare_used[0] and not rel.degraded for rel in later), point
    assert run.failover_counts[run.plan.remap[0]] == 1
    return error


def latch_cycles(run: FailoverRun, point: str) -> List[int]:
    return [cycle for name, cycle, _, _ in run.result.failover.events if name == point]


@cocotb.test()
async def bcr_error_between_points(dut):
    """A BCR error after the left point latched lane 0 and before the main point did."""
    seed = seed_of("test_failover_more", "bcr_error_between_points")
    plan = failover_plan(seed, align=24, crossings=140, spare_idle=True)
    assert plan.delay.align - plan.delay.h_left >= 16, plan.delay
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH)
    run.move(0, DEATH)
    await run.start()
    await run.sync()

    # acting at phase 0 keeps the frame rhythm, and the BX ID jumps to BCR_OFFSET
    schedule = DEATH + plan.delay.h_left + 6
    bcr_cycle = run.schedule_cycle(schedule) - plan.delay.phase + PHASES - BCR_EFFECT
    error = await bcr_error_run(run, bcr_cycle, BCR_WINDOW + plan.delay.align + 16)

    # a BCR error clears no latch, and main latches on the first frames sent after it
    left = latch_cycles(run, "left")
    main = latch_cycles(run, "main")
    assert len(left) == 1 and left[0] < error, left
    assert len(main) == 1 and main[0] > error, main


@cocotb.test()
async def bcr_error_while_spare_locks(dut):
    """A BCR error that moves the frame rhythm while the spare confirms its second frame."""
    seed = seed_of("test_failover_more", "bcr_error_while_spare_locks")
    plan = failover_plan(seed, crossings=120)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH)
    run.move(0, DEATH + 1)
    await run.start()
    await run.sync()

    # acting five cycles into the spare's second frame, in any timer phase but 0
    header = run.effect(0) + PHASES * (DEATH + 2) + plan.latencies[SPARE]
    effect = header + 5
    if (effect - run.effect(0)) % PHASES == 0:
        effect += 1
    error = await bcr_error_run(run, effect - BCR_EFFECT, BCR_WINDOW + plan.delay.align + 16)

    # the spare was still confirming, and no point had a passing spare frame before the BCR
    assert run.result.traces[SPARE].state[error + BCR_EFFECT] == CONFIRM
    for point in POINTS:
        cycles = latch_cycles(run, point)
        assert len(cycles) == 1 and cycles[0] > error, (point, cycles)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "clear_meets_drop_main",
    "clear_meets_drop_left",
    "clear_meets_drop_down",
    "selector_drop",
    "commit_while_spare_hunts",
    "spare_moved_while_hunting",
    "bcr_error_between_points",
    "bcr_error_while_spare_locks",
]
KNOWN = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_failover_more(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_remap_hunting_spare.py : REMAP commits while the spare hunts
# ============================================================================
from dataclasses import dataclass, field
from typing import Dict, Iterable, List, Optional, Set, Tuple

import cocotb
import pytest

import sim
from model import cluster, frames
from model.chip import down_payload
from model.config import BankConfig
from model.frames import FrameType, Mode, OutLane
from model.lanepath import CONFIRM, HUNT, LOCKED, NUM_LANES, OUT_AFTER_CHECK, PHASES
from tb.cases import seed_of
from test_failover import (DEATH, SPARE, FailoverRun, checked_range, failover_plan, finished,
                           used_lanes)
from test_failover_commit import HCAL_UNUSED, POINTS, expect, users
from test_failover_more import latch_events, second_spare
from test_lane_path import at_cycle

MODULE      = "test_remap_hunting_spare"
FAILED      = 0
# An HCAL commit writes all 512 match LUT rows under traffic, with up to 11
# wait states each, so its lane dies after about 520 crossings of programming.
DEATH_AT    = {Mode.ECAL: DEATH + 24, Mode.HCAL: 600}
TAIL        = 36
OLD_EPOCH   = 1
NEW_EPOCH   = 2
STATUS_WAIT = 5

POINT_OF = {OutLane.MAXIMA:     "main",
            OutLane.HALO_DOWN:  "down",
            OutLane.HALO_LEFT:  "left",
            OutLane.CANDIDATES: "main"}
FRAME_TYPE = {OutLane.MAXIMA:     FrameType.MAXIMA,
              OutLane.HALO_DOWN:  FrameType.HALO_ROW,
              OutLane.HALO_LEFT:  FrameType.HALO_COL,
              OutLane.CANDIDATES: FrameType.UNERASED}


# ----------------------------------------------------------------------------
# Expected outcome
# ----------------------------------------------------------------------------
@dataclass
class Case:
    """REMAP entries of the new bank and the outcome the specification gives."""

    remap: Dict[int, int]
    failures: Dict[int, Iterable[int]]
    latched: Optional[int] = None
    counts: Dict[int, int] = field(default_factory=dict)


def lost_crossings(failures: Dict[int, Iterable[int]], mode: int) -> Dict[str, Set[int]]:
    """Degraded crossings per read point, from the crossings in which each lane fails."""
    lost = {point: set() for point in POINTS}
    for lane, crossings in failures.items():
        for point in users(lane, mode):
            lost[point] |= set(crossings)
    return lost


def epoch_of(crossing: int, change: int) -> int:
    return OLD_EPOCH if crossing < change else NEW_EPOCH


# ----------------------------------------------------------------------------
# Judges
# ----------------------------------------------------------------------------
@dataclass
class Seen:
    """One output frame read at the pins."""

    crossing: int
    lane: int
    whole: bool
    ftype: int
    degraded: bool
    epoch: int
    right: bool


def frame_errors(seen: List[Seen], lost: Dict[str, Set[int]], change: int,
                 mode: int) -> List[str]:
    """Flags, epochs, types and payloads of the frames against the expected outcome."""
    errors = []
    for frame in seen:
        where = f"crossing {frame.crossing} {OutLane(frame.lane).name}"
        idle = mode == Mode.HCAL and frame.lane == OutLane.CANDIDATES
        ftype = FrameType.IDLE if idle else FRAME_TYPE[frame.lane]
        flagged = not idle and frame.crossing in lost[POINT_OF[frame.lane]]
        if not frame.whole:
            errors.append(f"{where}: no whole frame")
            continue
        if frame.ftype != ftype:
            errors.append(f"{where}: type {frame.ftype}, expected {int(ftype)}")
        if frame.epoch != epoch_of(frame.crossing, change):
            errors.append(f"{where}: epoch {frame.epoch}, expected "
                          f"{epoch_of(frame.crossing, change)}")
        if frame.degraded != flagged:
            errors.append(f"{where}: degraded {int(frame.degraded)}, expected {int(flagged)}")
        if not frame.degraded and not frame.right:
            errors.append(f"{where}: payload wrong and not degraded")
    return errors


def bank_errors(rows: List[Tuple[str, int, int, List[int], int]], banks: Tuple, change: int,
                lost: Dict[str, Set[int]], degraded: Dict[Tuple[str, int], bool]) -> List[str]:
    """Epoch, REMAP and SPARE of every release, and its degraded bit.

    A row is (point, crossing, epoch, REMAP, spare lane) of one model release.
    """
    errors = []
    for point, crossing, epoch, remap, spare in rows:
        bank = banks[0] if crossing < change else banks[1]
        where = f"{point} crossing {crossing}"
        if epoch != epoch_of(crossing, change):
            errors.append(f"{where}: epoch {epoch}")
        if remap != bank.remap or spare != bank.spare_lane:
            errors.append(f"{where}: read under the other bank")
        if degraded[(point, crossing)] != (crossing in lost[point]):
            errors.append(f"{where}: degraded {degraded[(point, crossing)]}")
    return errors


def status_errors(seen: Dict[str, int], want: Dict[str, int]) -> List[str]:
    """Registers read against their expected values. A value not read is an error."""
    errors = []
    for name, value in want.items():
        if name not in seen:
            errors.append(f"{name} not read")
        elif seen[name] != value:
            errors.append(f"{name} {seen[name]:#x}, expected {value:#x}")
    return errors


# ----------------------------------------------------------------------------
# Pins and registers
# ----------------------------------------------------------------------------
def frames_seen(run: FailoverRun, first: int, last: int) -> List[Seen]:
    mode = run.plan.mode
    seen = []
    for crossing in range(first, last):
        for lane in OutLane:
            rel = run.release(POINT_OF[lane], crossing)
            lanes = run.ideal(crossing, rel.bank)
            if lane == OutLane.HALO_LEFT:
                payload = lanes[0]
            elif lane == OutLane.HALO_DOWN:
                payload = down_payload(lanes)
            elif lane == OutLane.CANDIDATES and mode == Mode.HCAL:
                payload = [0] * frames.PAYLOAD_WORDS
            else:
                result = cluster.crossing_result(lanes, rel.bank)
                payload = result.max_words if lane == OutLane.MAXIMA else result.unerased_words
            words, present = run.out_words(lane, rel.check_cycle + OUT_AFTER_CHECK[rel.point])
            parsed = frames.parse_frame(words)
            seen.append(Seen(crossing=crossing, lane=lane, whole=all(present) and parsed.ok,
                             ftype=parsed.frame.ftype, degraded=bool(parsed.frame.degraded),
                             epoch=parsed.frame.epoch, right=parsed.frame.payload == list(payload)))
    return seen


async def read_status(run: FailoverRun, lanes: Iterable[int] = (),
                      remap: Iterable[int] = ()) -> Tuple[Dict[str, int], int]:
    """STATUS, the spare's sync state and CNT_FAILOVER of ``lanes``, with the cycle of the end."""
    env, regs = run.env, run.regs
    status = await env.read(regs.REG_STATUS)
    seen = {"armed":       status >> regs.STATUS_ARMED_SHIFT & 1,
            "shadow_free": status >> regs.STATUS_SHADOW_FREE_SHIFT & 1,
            "active_bank": status >> regs.STATUS_ACTIVE_BANK_SHIFT & 1,
            "epoch":       (status & regs.STATUS_EPOCH_MASK) >> regs.STATUS_EPOCH_SHIFT,
            "out_epoch":   (status & regs.STATUS_OUT_EPOCH_MASK) >> regs.STATUS_OUT_EPOCH_SHIFT}
    sync = await env.read(run.lane_address(SPARE, regs.LANE_STATUS))
    seen["spare_sync"] = sync & regs.LANE_STATUS_SYNC_MASK
    for lane in lanes:
        seen[f"failover{lane}"] = await env.read(run.lane_address(lane, regs.LANE_CNT_FAILOVER))
    active = regs.BANK_ACTIVE_BASE
    for logical in remap:
        seen[f"remap{logical}"] = await env.read(active + regs.BK_REMAP0 + 4 * logical)
    if remap:
        seen["spare"] = await env.read(active + regs.BK_SPARE)
    return seen, env.cycle


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
async def hunting_commit(dut, name: str, mode: int, arrange) -> None:
    """Lane 0 dies, its sender moves to a spare in hunt, and a REMAP commit fires then.

    The sender moves one crossing late, so the spare uses the next two frames
    to lock and writes the third. ``arrange`` sets up the other senders and
    returns the Case of the commit.
    """
    death = DEATH_AT[mode]
    crossings = death + TAIL
    plan = failover_plan(seed_of(MODULE, name), mode=mode, crossings=crossings)
    run = FailoverRun(dut, plan)
    change = death + 1
    written = death + 3
    run.kill(FAILED, death)
    run.move(FAILED, death + 1)
    case = arrange(run, death, change, written)
    dead = plan.remap[FAILED]

    await run.start()
    await run.sync()
    first_bank = run.bank()
    second = run.bank()
    for logical, physical in case.remap.items():
        second.remap[logical] = physical
    await run.commit(second, change)

    # armed, spare still silent
    before, done = await read_status(run, lanes=[dead])
    first_header = run.effect(0) + PHASES * (death + 1) + plan.latencies[SPARE]
    assert done < first_header, f"status read ends in cycle {done}, spare header {first_header}"
    errors = status_errors(before, {"armed": 1, "epoch": OLD_EPOCH, "spare_sync": HUNT,
                                    f"failover{dead}": 0})

    # the fire, seen from the spare's receiver
    fire = run.schedule_cycle(change + plan.delay.h_left)
    await at_cycle(run.env, fire - 2)
    sync = await run.env.read(run.lane_address(SPARE, run.regs.LANE_STATUS))
    sync &= run.regs.LANE_STATUS_SYNC_MASK
    run.dut._log.info(f"commit fires in cycle {fire}, spare sync {sync} in cycle {run.env.cycle}")
    if sync not in (HUNT, CONFIRM):
        errors.append(f"spare sync {sync} in cycle {run.env.cycle}, at the fire in {fire}")

    # after the main point took the failover crossing
    await at_cycle(run.env, run.schedule_cycle(written + plan.delay.align + STATUS_WAIT))
    moved = sorted(set(case.remap) | {FAILED})
    after, read_end = await read_status(run, lanes=range(NUM_LANES), remap=moved)
    assert read_end < run.schedule_cycle(crossings), "status read still running at the end"
    want = {"armed": 0, "shadow_free": 1, "active_bank": NEW_EPOCH & 1, "epoch": NEW_EPOCH,
            "out_epoch": NEW_EPOCH, "spare_sync": LOCKED,
            "spare": SPARE | 1 << run.regs.BK_SPARE_EN_SHIFT}
    want.update({f"remap{logical}": second.remap[logical] for logical in moved})
    want.update({f"failover{lane}": case.counts.get(lane, 0) for lane in range(NUM_LANES)})
    errors += status_errors(after, want)
    await finished(run)

    # the scenario holds: the commit fired before the spare locked
    trace = run.result.traces[SPARE]
    assert trace.state[run.model_cycle(fire)] in (HUNT, CONFIRM), "spare locked at the fire"
    model_counts = run.result.failover.counts(run.model_cycle(read_end))
    errors += status_errors(after, {f"failover{lane}": model_counts[lane]
                                    for lane in range(NUM_LANES)})

    # frames and releases against the specification
    first, last = checked_range(run)
    assert last > written + 8, (first, last)
    lost = lost_crossings(case.failures, mode)
    errors += frame_errors(frames_seen(run, first, last), lost, change, mode)
    rows, degraded = [], {}
    for point in POINTS:
        for crossing in range(first, last):
            rel = run.release(point, crossing)
            rows.append((point, crossing, rel.epoch, rel.bank.remap, rel.bank.spare_lane))
            degraded[(point, crossing)] = rel.degraded
    errors += bank_errors(rows, (first_bank, second), change, lost, degraded)
    assert not errors, "\n".join(errors[:12])

    # latches of the failed lane
    wanted = [] if case.latched is None else [(case.latched, FAILED)]
    for point in POINTS:
        assert latch_events(run, point) == wanted, (point, latch_events(run, point))
    assert not run.result.failover.drops, run.result.failover.drops
    expect(run, FAILED, range(first, death), passed=True, spare=False)
    expect(run, FAILED, range(written, last), passed=True, spare=case.latched is not None)
    for lane, failing in case.failures.items():
        expect(run, lane, [n for n in failing if first <= n < last], passed=False, spare=False)
    for lane in (set(case.remap) & set(used_lanes(mode))) - set(case.failures):
        expect(run, lane, range(first, last), passed=True, spare=False)
    for point in POINTS:
        flagged = sorted(n for n in lost[point] if first <= n < last)
        run.dut._log.info(f"{point} point: {len(flagged)} degraded crossings from "
                          f"{flagged[0]} to {flagged[-1]}, latched {latch_events(run, point)}")


# ----------------------------------------------------------------------------
# Failed lane given another physical lane
# ----------------------------------------------------------------------------
def failed_lane_to_spare(run: FailoverRun, death: int, change: int, written: int) -> Case:
    """REMAP names the hunting spare as the failed lane's primary, SPARE unchanged."""
    return Case(remap={FAILED: SPARE}, failures={FAILED: range(death, written)})


def failed_lane_to_free_link(run: FailoverRun, death: int, change: int, written: int) -> Case:
    """REMAP names a locked unused link, which the sender also feeds from the commit."""
    plan = run.plan
    link = second_spare(run, HCAL_UNUSED)
    run.standby.add(link)
    run.move(FAILED, change, physical=link)
    return Case(remap={FAILED: link, HCAL_UNUSED: plan.remap[FAILED]},
                failures={FAILED: range(death, change)})


@cocotb.test()
async def failed_lane_to_spare_ecal(dut):
    """ECAL mode: the failed lane is mapped onto the spare lane itself, which passes as primary."""
    await hunting_commit(dut, "failed_lane_to_spare_ecal", Mode.ECAL, failed_lane_to_spare)


@cocotb.test()
async def failed_lane_to_spare_hcal(dut):
    """HCAL mode: the failed lane is mapped onto the spare lane itself, which passes as primary."""
    await hunting_commit(dut, "failed_lane_to_spare_hcal", Mode.HCAL, failed_lane_to_spare)


@cocotb.test()
async def failed_lane_to_free_link_hcal(dut):
    """HCAL mode: the failed lane is mapped onto the free link of unused lane 22."""
    await hunting_commit(dut, "failed_lane_to_free_link_hcal", Mode.HCAL,
                         failed_lane_to_free_link)


# ----------------------------------------------------------------------------
# Healthy lane mapped onto the hunting spare
# ----------------------------------------------------------------------------
def lane_onto_spare(other: int):
    def arrange(run: FailoverRun, death: int, change: int, written: int) -> Case:
        """Lane ``other`` reads the spare as its primary and fails on lane ID 0."""
        plan = run.plan
        return Case(remap={other: SPARE},
                    failures={FAILED: range(death, written), other: range(change, plan.crossings)},
                    latched=written, counts={plan.remap[FAILED]: 1})
    return arrange


@cocotb.test()
async def lane_onto_spare_ecal(dut):
    """ECAL mode: preshower lane 18 is mapped onto the spare that carries lane 0."""
    await hunting_commit(dut, "lane_onto_spare_ecal", Mode.ECAL, lane_onto_spare(18))


@cocotb.test()
async def lane_onto_spare_hcal(dut):
    """HCAL mode: tower lane 5 is mapped onto the spare that carries lane 0."""
    await hunting_commit(dut, "lane_onto_spare_hcal", Mode.HCAL, lane_onto_spare(5))


# ----------------------------------------------------------------------------
# Two healthy lanes swapped
# ----------------------------------------------------------------------------
def lanes_swapped(first_lane: int, second_lane: int):
    def arrange(run: FailoverRun, death: int, change: int, written: int) -> Case:
        """The senders swap the two links at the commit crossing."""
        plan = run.plan
        one, two = plan.remap[first_lane], plan.remap[second_lane]

        # the down point must still cover a tower lane sent on the other link
        plan.latencies[two] = plan.latencies[one]
        run.move(first_lane, change, physical=two)
        run.move(second_lane, change, physical=one)
        return Case(remap={first_lane: two, second_lane: one},
                    failures={FAILED: range(death, written)},
                    latched=written, counts={plan.remap[FAILED]: 1})
    return arrange


@cocotb.test()
async def lanes_swapped_ecal(dut):
    """ECAL mode: tower lane 3 and halo column lane 17 swap links."""
    await hunting_commit(dut, "lanes_swapped_ecal", Mode.ECAL, lanes_swapped(3, 17))


@cocotb.test()
async def lanes_swapped_hcal(dut):
    """HCAL mode: tower lane 1 and ECAL maxima lane 19 swap links."""
    await hunting_commit(dut, "lanes_swapped_hcal", Mode.HCAL, lanes_swapped(1, 19))


# ----------------------------------------------------------------------------
# Judges on planted faults
# ----------------------------------------------------------------------------
def test_judges_catch_faults():
    """Every judge passes the expected outcome and reports each planted fault."""
    change = 11
    lost = lost_crossings({FAILED: range(10, 13), 5: range(change, 14)}, Mode.HCAL)
    assert lost == {"left": {10, 11, 12}, "down": {10, 11, 12, 13}, "main": {10, 11, 12, 13}}

    def frame(crossing, lane, **changes):
        idle = lane == OutLane.CANDIDATES
        values = dict(crossing=crossing, lane=lane, whole=True,
                      ftype=FrameType.IDLE if idle else FRAME_TYPE[lane],
                      degraded=not idle and crossing in lost[POINT_OF[lane]],
                      epoch=epoch_of(crossing, change), right=True)
        values.update(changes)
        return Seen(**values)

    good = [frame(crossing, lane) for crossing in range(8, 16) for lane in OutLane]
    assert frame_errors(good, lost, change, Mode.HCAL) == []
    planted = [frame(10, OutLane.HALO_LEFT, degraded=False),
               frame(14, OutLane.MAXIMA, degraded=True),
               frame(11, OutLane.HALO_DOWN, epoch=OLD_EPOCH),
               frame(15, OutLane.MAXIMA, right=False),
               frame(9, OutLane.HALO_LEFT, whole=False),
               frame(9, OutLane.CANDIDATES, ftype=FrameType.MAXIMA),
               frame(12, OutLane.CANDIDATES, degraded=True)]
    for fault in planted:
        assert len(frame_errors([fault], lost, change, Mode.HCAL)) == 1, fault

    old, new = BankConfig(), BankConfig()
    new.remap[5] = SPARE
    banks = (old, new)
    rows = [(point, crossing, epoch_of(crossing, change), banks[crossing >= change].remap,
             SPARE) for point in POINTS for crossing in range(8, 16)]
    flags = {(point, crossing): crossing in lost[point] for point in POINTS
             for crossing in range(8, 16)}
    assert bank_errors(rows, banks, change, lost, flags) == []
    mixed = [("main", 12, NEW_EPOCH, old.remap, SPARE)]
    assert len(bank_errors(mixed, banks, change, lost, flags)) == 1
    stale = [("down", 10, NEW_EPOCH, old.remap, SPARE)]
    assert len(bank_errors(stale, banks, change, lost, flags)) == 1
    assert len(bank_errors(rows, banks, change, lost, {**flags, ("left", 13): True})) == 1

    want = {"epoch": NEW_EPOCH, "failover3": 1}
    assert status_errors(dict(want), want) == []
    assert len(status_errors({"epoch": NEW_EPOCH, "failover3": 0}, want)) == 1
    assert len(status_errors({"epoch": NEW_EPOCH}, want)) == 1


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "failed_lane_to_spare_ecal",
    "failed_lane_to_spare_hcal",
    "failed_lane_to_free_link_hcal",
    "lane_onto_spare_ecal",
    "lane_onto_spare_hcal",
    "lanes_swapped_ecal",
    "lanes_swapped_hcal",
]
KNOWN = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_remap_hunting_spare(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

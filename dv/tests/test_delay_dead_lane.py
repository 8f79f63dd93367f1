# ============================================================================
# test_delay_dead_lane.py : dead lanes after setup writes that discard frames
# ============================================================================
from dataclasses import dataclass
from typing import Dict, List, Set

import cocotb
import pytest

import sim
from model import frames
from model.frames import FrameType, Mode, OutLane
from model.lanepath import SLOTS, SetupWrite
from tb.cases import seed_of
from tb.env import Delay
from tb.serializer import Fault
from test_commit_traffic import TrafficRun
from test_registers import BX_SYNCED, PHASES, started
from test_setup_traffic import compare_frames
from test_silent_frames import at_offset, crossings, sent_crossing, timed_write

MODULE     = "test_delay_dead_lane"
ORBIT      = 64
LONG_ORBIT = 96
BCR_OFFSET = 9
HIGH_ALIGN = 14
DEAD_SPAN  = ORBIT + 4
RELOCK     = 5
SETTLE     = 36
SILENT     = "silent"
BAD_CRC    = "bad_crc"

DOWN_LANES   = set(range(16)) | {17}
ECAL_VICTIMS = (0, 17, 20, 5)


# ----------------------------------------------------------------------------
# Run with lanes that stop sending
# ----------------------------------------------------------------------------
@dataclass
class Death:
    """Physical lane ``lane`` sends nothing or bad CRC words for crossings [first, last)."""

    lane: int
    first: int
    last: int
    kind: str


class DeadLaneRun(TrafficRun):
    """Shower traffic with no BCR after the first, where chosen lanes die for a while."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.deaths: List[Death] = []
        self.silent: Dict[int, Set[int]] = {}

    def source(self, lane: int, crossing: int, bx: int):
        if crossing in self.silent.get(lane, ()):
            return None
        return super().source(lane, crossing, bx)

    def kill(self, death: Death):
        if death.kind == SILENT:
            self.silent.setdefault(death.lane, set()).update(range(death.first, death.last))
        else:
            for crossing in range(death.first, death.last):
                self.env.serializer.inject(death.lane, crossing, Fault.crc(word=1 + crossing % 8,
                                                                           bit=crossing % 32))
        self.deaths.append(death)

    def dead(self, lane: int, crossing: int) -> bool:
        return any(death.lane == lane and death.first <= crossing < death.last
                   for death in self.deaths)


async def dead_lane_run(dut, name: str, mode: int = Mode.ECAL) -> DeadLaneRun:
    """Started traffic on orbit 64, with ALIGN deep and H_DOWN just below a working ALIGN."""
    bench = await started(dut)
    run = DeadLaneRun(bench, mode, seed_of(MODULE, name), ORBIT, BCR_OFFSET, natural_bcr=False)
    base = run.delay
    h_down = max(base.h_down, base.align - 1)
    run.delay = Delay(base.h_left, h_down, HIGH_ALIGN, base.phase)
    await run.start()
    await crossings(run, HIGH_ALIGN + 4)
    return run


# ----------------------------------------------------------------------------
# Setup writes with a death timed from them
# ----------------------------------------------------------------------------
async def write_delay(run: DeadLaneRun, delay: Delay, completes: int) -> int:
    done = await timed_write(run, run.regs.REG_DELAY, delay.pack(),
                             SetupWrite(0, delay=(delay.h_left, delay.h_down, delay.align,
                                                  delay.phase)), completes)
    run.env.delay = delay
    return done


async def delay_with_death(run: DeadLaneRun, delay: Delay, offset: int, lane: int,
                           distance: int, kind: str) -> int:
    """DELAY written at a schedule offset, and ``lane`` dead from ``distance`` crossings after
    the crossing of the write until DEAD_SPAN crossings after it."""
    completes = run.env.next_cycle(at_offset(run, offset), 3)
    crossing = run.env.timeline.locate(completes)[0]
    run.kill(Death(lane, crossing + 1 + distance, crossing + 1 + DEAD_SPAN, kind))
    return await write_delay(run, delay, completes)


async def orbit_with_death(run: DeadLaneRun, orbit: int, lane: int, distance: int,
                           kind: str) -> int:
    """ORBIT_LEN written in phase 3 of a crossing with BX ID 4 to 39, and ``lane`` dead from
    ``distance`` crossings after it. The senders follow the new length from the next crossing."""
    env = run.env
    timeline = env.timeline

    def fits(cycle: int) -> bool:
        crossing, phase = timeline.locate(cycle)
        return phase == 3 and 4 <= timeline.bx(crossing) < 40

    completes = run.env.next_cycle(fits, 4)
    crossing = timeline.locate(completes)[0]
    run.kill(Death(lane, crossing + 1 + distance, crossing + 1 + DEAD_SPAN, kind))
    done = await timed_write(run, run.regs.REG_ORBIT_LEN, orbit, SetupWrite(0, orbit_len=orbit),
                             completes)
    timeline.set_orbit(orbit, timeline.locate(done)[0] + 1)
    run.orbit = orbit
    return done


async def after_death(run: DeadLaneRun):
    """Wait until the last dead lane sends again and its receiver can have locked."""
    env = run.env
    await env.until(env.timeline.start(run.deaths[-1].last + RELOCK))


async def lowering_round(run: DeadLaneRun, low: Delay, lane: int, distance: int, kind: str,
                         index: int):
    """ALIGN lowered with a lane dying after the write, then raised back once it lives again."""
    high = run.env.delay
    await delay_with_death(run, low, index % PHASES, lane, distance, kind)
    await after_death(run)
    await write_delay(run, high, run.env.next_cycle(at_offset(run, (3 * index + 5) % PHASES), 3))
    await crossings(run, SETTLE)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def consumers(out_lane: int, mode: int) -> Set[int]:
    """Logical lanes whose data an output frame is computed from."""
    if out_lane == OutLane.HALO_LEFT:
        return {0}
    if out_lane == OutLane.HALO_DOWN:
        return set(DOWN_LANES)
    return set(frames.used_lanes(mode))


def dead_lane_data(out_lane: int, lane: int, payload: List[int]) -> int:
    """Bits of an output payload that carry the towers of ``lane``, or -1 where none do."""
    if out_lane == OutLane.HALO_LEFT and lane == 0:
        return sum(payload)
    if out_lane == OutLane.HALO_DOWN and lane < 16:
        return (payload[lane // 4] >> (8 * (lane % 4))) & 0xFF
    if out_lane == OutLane.HALO_DOWN and lane == 17:
        return payload[4] & 0xFF
    return -1


def check_dead_crossings(run: DeadLaneRun) -> int:
    """Every frame computed from a crossing that a dead lane never sent whole must be degraded,
    with that lane's towers zero where the frame carries them. Returns the frames checked."""
    bench, env = run.bench, run.env
    checked = 0
    zeroed = 0
    for out_lane, monitor in enumerate(env.monitors):
        uses = consumers(out_lane, run.mode)
        for item in monitor.frames:
            frame = item.frame
            if frame.ftype == FrameType.IDLE or not item.crc_ok:
                continue
            crossing = sent_crossing(run, frame.bx, item.cycle)
            dead = [lane for lane in uses if crossing is not None and run.dead(lane, crossing)]
            if not dead:
                continue
            checked += 1
            bench.check(frame.degraded,
                        f"lane {out_lane}, cycle {item.cycle}: BX {frame.bx} (crossing "
                        f"{crossing}) not degraded, lanes {dead} sent no good frame")
            for lane in dead:
                data = dead_lane_data(out_lane, lane, frame.payload)
                zeroed += data == 0
                bench.check(data <= 0, f"lane {out_lane}, cycle {item.cycle}: BX {frame.bx} "
                            f"(crossing {crossing}) carries data of dead lane {lane}")
    env.dut._log.info(f"{checked} frames of dead crossings checked, {zeroed} with the dead "
                      "lane's towers seen as zero")
    return checked


def stale_setups(run: DeadLaneRun) -> int:
    """Crossings whose slot only the discard clears.

    The main point skipped the crossing and the next one of its slot, the dead lane sent
    neither that next one nor the one after, and the main point reads that last one, with
    the same BX ID on orbit 64, outside any window of degraded crossings.
    """
    result = run.result
    read = {}
    for rel in result.releases["main"]:
        cycle = rel.check_cycle + run.origin
        crossing = sent_crossing(run, rel.bx, cycle + 1)
        if crossing is not None:
            read[crossing] = result.timeline.disturbed[rel.check_cycle]
    count = 0
    for death in run.deaths:
        for crossing in range(death.first - SLOTS, death.first):
            later = crossing + SLOTS, crossing + 2 * SLOTS
            if (crossing not in read and later[0] not in read and read.get(later[1]) is False
                    and all(run.dead(death.lane, other) for other in later)):
                count += 1
    return count


async def finish_dead(run: DeadLaneRun, label: str, least: int, stale: int = 0):
    bench, env, regs = run.bench, run.env, run.regs
    await crossings(run, env.delay.align + 8)
    run.running = False
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="setup writes are no BCR errors")
    await bench.expect(regs.REG_STATUS, BX_SYNCED, mask=BX_SYNCED, what="still synchronized")
    run.run_model()

    problems = compare_frames(run)
    for text in problems[:16] + problems[-1:]:
        bench.note(f"{label}: {text}")
    for cycle, text in env.monitor_errors()[:8]:
        bench.note(f"monitor, cycle {cycle}: {text}")

    checked = check_dead_crossings(run)
    bench.check(checked >= least, f"{label}: only {checked} frames of dead crossings checked, "
                f"at least {least} expected")
    setups = stale_setups(run)
    env.dut._log.info(f"{label}: {setups} crossings whose slot only the discard clears")
    bench.check(setups >= stale, f"{label}: {setups} crossings whose slot only the discard "
                f"clears, at least {stale} expected")
    clean = sum(1 for lane_frames in run.result.frames for frame in lane_frames
                if not frame.degraded and frame.frame_type != FrameType.IDLE)
    bench.check(clean >= 100, f"{label}: only {clean} clean frames in the model")
    env.dut._log.info(f"{label}: {len(run.deaths)} deaths, {len(run.setup_writes)} setup "
                      f"writes, {clean} clean frames in the model")
    bench.finish()


# ----------------------------------------------------------------------------
# ALIGN lowered, a lane dead at every distance within the old ALIGN
# ----------------------------------------------------------------------------
async def align_sweep(dut, name: str, step, kinds=(SILENT,), mode: int = Mode.ECAL,
                      victims=ECAL_VICTIMS, stride: int = 1):
    """One round per distance from 0 to HIGH_ALIGN, the lowered ALIGN given by ``step``."""
    run = await dead_lane_run(dut, name, mode)
    high = run.env.delay
    for index, distance in enumerate(range(0, HIGH_ALIGN + 1, stride)):
        align = step(high, index)
        low = Delay(high.h_left, high.h_down, align, high.phase)
        await lowering_round(run, low, victims[index % len(victims)], distance,
                             kinds[index % len(kinds)], index)
    await finish_dead(run, name, least=8 * (HIGH_ALIGN // stride))


def by_one(high: Delay, index: int) -> int:
    return high.align - 1


def by_several(high: Delay, index: int) -> int:
    return max(high.h_down + 1, high.align - 3 - index % 5)


def to_minimum(high: Delay, index: int) -> int:
    return high.h_down + 1


def mixed(high: Delay, index: int) -> int:
    return (by_one, by_several, to_minimum)[index % 3](high, index)


@cocotb.test()
async def align_by_one_silent(dut):
    """ALIGN lowered by one, a lane silent from 0 to ALIGN crossings after the write."""
    await align_sweep(dut, "align_by_one_silent", by_one)


@cocotb.test()
async def align_by_several_silent(dut):
    """ALIGN lowered by three to seven, a lane silent from 0 to ALIGN crossings after the write."""
    await align_sweep(dut, "align_by_several_silent", by_several)


@cocotb.test()
async def align_to_minimum_silent(dut):
    """ALIGN lowered to H_DOWN + 1, a lane silent from 0 to ALIGN crossings after the write."""
    await align_sweep(dut, "align_to_minimum_silent", to_minimum)


@cocotb.test()
async def align_lowered_bad_crc(dut):
    """ALIGN lowered by one, several and to the minimum, a lane sending only bad CRC words."""
    await align_sweep(dut, "align_lowered_bad_crc", mixed, (BAD_CRC,))


@cocotb.test()
async def align_lowered_hcal(dut):
    """HCAL mode, ALIGN lowered, tower and ECAL maxima lanes silent or with bad CRC words."""
    await align_sweep(dut, "align_lowered_hcal", mixed, (SILENT, BAD_CRC), Mode.HCAL,
                      (0, 18, 17, 21), 2)


@cocotb.test()
async def align_lowered_selector(dut):
    """Selector mode, ALIGN lowered, source lanes silent or with bad CRC words."""
    await align_sweep(dut, "align_lowered_selector", mixed, (SILENT, BAD_CRC), Mode.SELECTOR,
                      (0, 9, 15), 2)


# ----------------------------------------------------------------------------
# ALIGN lowered twice, the second skip reaching the slots the first one left
# ----------------------------------------------------------------------------
@cocotb.test()
async def align_lowered_twice(dut):
    """Two lowering writes at offset 9 fewer than 32 crossings apart, a lane silent after the first.

    Without the discard, a slot that the first write skips keeps its frame when the second
    write skips the next crossing of that slot, and on orbit 64 the crossing after that has
    the same BX ID and is read after the window of the second write. The gap that lines the
    two skips up is 32 less the drop of the second write and the slot's place in the first skip.
    """
    run = await dead_lane_run(dut, "align_lowered_twice")
    env = run.env
    high = env.delay
    middle = Delay(high.h_left, high.h_down, high.align - 4, high.phase)
    lowest = Delay(high.h_left, high.h_down, high.h_down + 1, high.phase)
    nearer = Delay(high.h_left, high.h_down, middle.align - 1, high.phase)
    rounds = [(32 - place - (middle.align - lowest.align), lowest) for place in range(4)]
    rounds += [(31 - place, nearer) for place in range(2)]
    for index, (gap, low) in enumerate(rounds):
        lane = ECAL_VICTIMS[index % len(ECAL_VICTIMS)]
        first = await delay_with_death(run, middle, PHASES - 1, lane, index % 3, SILENT)
        completes = env.timeline.start(env.timeline.locate(first)[0] + gap)
        while not at_offset(run, PHASES - 1)(completes):
            completes += 1
        await write_delay(run, low, completes)
        await after_death(run)
        await write_delay(run, high, run.env.next_cycle(at_offset(run, 4), 3))
        await crossings(run, SETTLE)
    await finish_dead(run, "align_lowered_twice", least=60, stale=len(rounds))


# ----------------------------------------------------------------------------
# ORBIT_LEN changed, a lane dead at every distance within ALIGN
# ----------------------------------------------------------------------------
@cocotb.test()
async def orbit_len_dead_lane(dut):
    """ORBIT_LEN moved between 64 and 96, a lane silent or with bad CRC words after each write."""
    run = await dead_lane_run(dut, "orbit_len_dead_lane")
    for index, distance in enumerate(range(0, HIGH_ALIGN + 1)):
        orbit = LONG_ORBIT if run.orbit == ORBIT else ORBIT
        kind = SILENT if index % 2 == 0 else BAD_CRC
        await orbit_with_death(run, orbit, ECAL_VICTIMS[index % len(ECAL_VICTIMS)], distance,
                               kind)
        await after_death(run)
        await crossings(run, SETTLE)
    await finish_dead(run, "orbit_len_dead_lane", least=8 * HIGH_ALIGN)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "align_by_one_silent",
    "align_by_several_silent",
    "align_to_minimum_silent",
    "align_lowered_bad_crc",
    "align_lowered_hcal",
    "align_lowered_selector",
    "align_lowered_twice",
    "orbit_len_dead_lane",
]
KNOWN: dict = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_delay_dead_lane(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

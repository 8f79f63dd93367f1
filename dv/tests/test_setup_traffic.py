# ============================================================================
# test_setup_traffic.py : setup register writes under lane traffic
# ============================================================================
from typing import List

import cocotb
import pytest

import sim
from model.frames import Mode
from model.lanepath import BCR_DISTURB, SetupWrite, counter_value, latency_register
from tb.env import BCR_EFFECT, Delay
from test_commit_traffic import FRAME_WORDS, MAIN_TO_HEADER, PHASES, TrafficRun
from test_registers import BX_SYNCED, IRQ_BCR_ERROR, started

WRITE_OFFSET = 4
SPACING      = 40


# ----------------------------------------------------------------------------
# Writes at a chosen schedule offset
# ----------------------------------------------------------------------------
def offset_cycle(run: TrafficRun, lead: int = 3) -> int:
    """First cycle ``lead`` or more cycles away at schedule offset WRITE_OFFSET."""
    env = run.env
    return env.next_cycle(lambda cycle: env.schedule_offset(cycle) == WRITE_OFFSET, lead)


async def write_at(run: TrafficRun, address: int, value: int, write: SetupWrite,
                   completes: int) -> int:
    """A setup write whose second access cycle is ``completes``, recorded for the model."""
    bench = run.bench
    access = await bench.write(address, value, setup=completes - 2)
    bench.check(not access.error and access.last == completes,
                f"write 0x{value:08x} to {bench.map.name(address)}: PSLVERR "
                f"{int(access.error)}, completed in cycle {access.last}, due {completes}")
    write.cycle = access.last
    run.setup_writes.append(write)
    return access.last


async def setup_write(run: TrafficRun, address: int, value: int, write: SetupWrite):
    """One write completing at schedule offset WRITE_OFFSET, recorded for the model."""
    return await write_at(run, address, value, write, offset_cycle(run))


async def write_delay(run: TrafficRun, delay: Delay):
    await setup_write(run, run.regs.REG_DELAY, delay.pack(),
                      SetupWrite(0, delay=(delay.h_left, delay.h_down, delay.align, delay.phase)))
    run.env.follow_delay(delay)


async def write_orbit(run: TrafficRun, orbit: int):
    """A new orbit length for the block and its senders alike, away from any wrap."""
    timeline = run.env.timeline
    completes = await setup_write(run, run.regs.REG_ORBIT_LEN, orbit,
                                  SetupWrite(0, orbit_len=orbit))
    timeline.set_orbit(orbit, timeline.locate(completes)[0] + 1)
    run.orbit = orbit


async def crossings(run: TrafficRun, count: int):
    await run.env.cycles(PHASES * count)


# ----------------------------------------------------------------------------
# Comparison by header cycle
# ----------------------------------------------------------------------------
def degraded_only(seen: List[int], want: List[int]) -> bool:
    """True when two frames differ in the degraded bit alone."""
    flag = 1 << 4
    return (seen[0] ^ want[0]) == flag and seen[1:9] == want[1:9]


def compare_frames(run: TrafficRun) -> List[str]:
    """Every output frame after the first BCR settled, at the model's header cycles."""
    env, result = run.env, run.result
    settle = env.moves[0] + run.delay.phase + MAIN_TO_HEADER + 2 * PHASES
    last = env.cycle - FRAME_WORDS
    problems = []
    counted = 0
    flag_only = 0
    for lane, lane_frames in enumerate(result.frames):
        want = {frame.header_cycle + run.origin: frame for frame in lane_frames
                if settle <= frame.header_cycle + run.origin <= last}
        seen = {item.cycle: item for item in env.monitors[lane].frames
                if settle <= item.cycle <= last}
        counted += len(want)
        for cycle in sorted(set(want) | set(seen)):
            frame, item = want.get(cycle), seen.get(cycle)
            if frame is None:
                problems.append(f"lane {lane}: frame BX {item.frame.bx} in cycle {cycle}, "
                                f"none expected")
            elif item is None:
                problems.append(f"lane {lane}: no frame in cycle {cycle}, expected BX {frame.bx}")
            elif degraded_only(item.words, frame.words):
                flag_only += 1
                problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} degraded "
                                f"{int(not frame.degraded)}, model {int(frame.degraded)}")
            elif item.words != frame.words:
                got = item.frame
                fields = (got.bx, got.epoch, got.degraded, got.ftype)
                problems.append(f"lane {lane}, cycle {cycle}: (BX, epoch, degraded, type) "
                                f"{fields}, model ({frame.bx}, {frame.epoch}, "
                                f"{int(frame.degraded)}, {frame.frame_type})"
                                + (", payload differs" if item.words[1:9] != frame.words[1:9]
                                   else ""))
    if not counted:
        problems.append("no frame compared")
    if problems:
        problems.append(f"{len(problems)} of {counted} frames differ from the model, "
                        f"{flag_only} in the degraded bit alone")
    return problems


async def finish_setup(run: TrafficRun, label: str, errors_expected: int = 0):
    bench, env, regs = run.bench, run.env, run.regs
    await crossings(run, env.delay.align + 8)
    run.running = False
    await bench.expect(regs.REG_BCR_ERRORS, errors_expected, what="setup writes are no BCR errors")
    await bench.expect(regs.REG_IRQ_STATUS, 0, mask=IRQ_BCR_ERROR, what="no BCR_ERROR event")
    await bench.expect(regs.REG_STATUS, BX_SYNCED, mask=BX_SYNCED, what="still synchronized")
    run.run_model()
    problems = compare_frames(run)
    ordered = sorted(problems[:-1], key=lambda text: "degraded" in text and "model (" not in text)
    for text in ordered[:12] + problems[-1:]:
        bench.note(f"{label}: {text}")
    for cycle, text in env.monitor_errors()[:16]:
        bench.note(f"monitor, cycle {cycle}: {text}")
    degraded = sum(frame.degraded for lane_frames in run.result.frames for frame in lane_frames)
    env.dut._log.info(f"{label}: {len(run.setup_writes)} setup writes, {len(run.result.frames[0])} "
                      f"maxima frames in the model, {degraded} frames degraded")


async def setup_run(dut, orbit: int = 97, offset: int = 9) -> TrafficRun:
    bench = await started(dut)
    run = TrafficRun(bench, Mode.ECAL, bench.seed * 13 + orbit, orbit, offset)
    await run.start()
    await crossings(run, run.delay.align + 4)
    return run


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def bcr_offset_under_traffic(dut):
    """A BCR_OFFSET write touches no crossing, and the next BCR compares against it."""
    run = await setup_run(dut)
    env = run.env

    # the write comes a few clean crossings after the first BCR's window
    window_end = env.moves[0] + BCR_EFFECT + run.delay.phase + PHASES * BCR_DISTURB
    await env.until(window_end + MAIN_TO_HEADER + 4 * PHASES)

    # the orbit BCRs follow the new offset from the next wrap on
    new = (run.offset + 31) % run.orbit
    await setup_write(run, run.regs.REG_BCR_OFFSET, new, SetupWrite(0, bcr_offset=new))
    run.offset = new
    env.timeline.offset = new
    await crossings(run, 2 * run.orbit)
    await finish_setup(run, "BCR_OFFSET")
    degraded = [frame for frame in run.result.frames[0]
                if frame.header_cycle + run.origin >= window_end + MAIN_TO_HEADER
                and frame.degraded]
    run.bench.check(not degraded, f"{len(degraded)} maxima frames degraded in the model")
    run.bench.check(run.wraps >= 1, f"{run.wraps} BCRs on the orbit wrap")
    run.bench.finish()


@cocotb.test()
async def lane_latency_under_traffic(dut):
    """A wrong LANE_LATENCY zeroes its lane, a matching one taken with the sender's step does not."""
    run = await setup_run(dut)
    bench, env, regs = run.bench, run.env, run.regs
    lane = min(range(16), key=lambda index: run.latencies[index])
    address = bench.map.lane(lane, regs.LANE_LATENCY)
    latency = run.latencies[lane]

    # one crossing too many for six crossings
    wrong = latency + PHASES
    await setup_write(run, address, latency_register(wrong), SetupWrite(0, lane=lane,
                                                                        latency=wrong))
    await crossings(run, 6)
    await setup_write(run, address, latency_register(latency), SetupWrite(0, lane=lane,
                                                                          latency=latency))
    await crossings(run, 4)

    # the sender steps later by three cycles and the register follows between two headers
    step = 3
    crossing = env.timeline.locate(env.cycle)[0] + 3
    env.serializer.set_latency(lane, latency + step, crossing)
    before = env.timeline.start(crossing - 1) + latency
    await env.until(before + 1)
    access = await bench.write(address, latency_register(latency + step))
    bench.check(access.last < env.timeline.start(crossing) + latency + step,
                "the LANE_LATENCY write completed after the first moved header")
    run.setup_writes.append(SetupWrite(access.last, lane=lane, latency=latency + step))
    await crossings(run, 12)
    await finish_setup(run, "LANE_LATENCY")

    counts = await bench.read(bench.map.lane(lane, regs.LANE_CNT_BX))
    want = counter_value(run.result.traces[lane].bx_events, [], counts.first - run.origin - 1)
    bench.check(want >= 6 and counts.data == want,
                f"CNT_BX of lane {lane} is {counts.data}, model {want}")
    bench.finish()


@cocotb.test()
async def orbit_under_traffic(dut):
    """ORBIT_LEN writes that grow and shrink the orbit degrade 32 crossings and cut no frame."""
    run = await setup_run(dut, orbit=97, offset=9)
    env = run.env
    for orbit in (131, 83):
        while not 4 <= env.timeline.bx(env.timeline.locate(env.cycle)[0]) < 40:
            await crossings(run, 1)
        await write_orbit(run, orbit)
        await crossings(run, SPACING + orbit)
    await finish_setup(run, "ORBIT_LEN")
    run.bench.check(run.wraps >= 2, f"{run.wraps} BCRs on the orbit wrap")
    run.bench.finish()


@cocotb.test()
async def delay_under_traffic(dut):
    """DELAY writes that move each read point and the release phase up and down."""
    run = await setup_run(dut, orbit=211, offset=30)
    base = run.env.delay
    steps = [
        Delay(base.h_left, base.h_down, base.align + 2, base.phase),
        Delay(base.h_left + 1, base.h_down + 2, base.align + 3, base.phase),
        Delay(base.h_left, base.h_down, base.align, (base.phase + 3) % PHASES),
        Delay(base.h_left, base.h_down, base.align, base.phase),
    ]
    for delay in steps:
        await write_delay(run, delay)
        await crossings(run, SPACING)
    await finish_setup(run, "DELAY")
    run.bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "bcr_offset_under_traffic",
    "lane_latency_under_traffic",
    "orbit_under_traffic",
    "delay_under_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_setup_traffic(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_first_crossing_writes.py : first crossings after reset with early inputs
# ============================================================================
from typing import Dict, List, Optional, Sequence, Tuple

import cocotb
import pytest
from cocotb.triggers import RisingEdge

import sim
from model import frames
from model.chip import (OUT_HALO_DOWN, OUT_HALO_LEFT, RESTART_HALO_LAST, RESTART_MAIN_LAST,
                        ChipModel)
from model.config import BankConfig, SetupConfig
from model.lanepath import (BCR_DISTURB, BCR_EFFECT, FT_TOWER, SetupWrite, build_frame,
                            counter_value, header_word, status_value)
from tb.cases import seed_of
from tb.env import HALO_TO_HEADER, MAIN_TO_HEADER, PHASES, Delay, Env, at_cycle
from tb.pin_apb import PinTransfer
from test_first_crossing_points import RESET_TYPES, PinRecord

MODULE       = "test_first_crossing_writes"
RESET_LOW    = 4
RUN_CYCLES   = 32 + PHASES * 8
NEW_DELAY    = Delay(h_left=3, h_down=6, align=11, phase=7)
NEW_ORBIT    = 64
HALO_LANES   = (OUT_HALO_LEFT, OUT_HALO_DOWN)
HELD_DELAY   = Delay(h_left=1, h_down=2, align=4, phase=9)
HELD_BCR     = 15
HELD_FRAMES  = 6
HELD_CYCLES  = 130
PROBE_LANE   = 0
RESET_SETUP  = SetupConfig()
RESET_DELAY  = Delay(RESET_SETUP.h_left, RESET_SETUP.h_down, RESET_SETUP.align,
                     RESET_SETUP.release_phase)


def point_delay(lane: int, delay: Delay) -> int:
    if lane == OUT_HALO_LEFT:
        return delay.h_left
    if lane == OUT_HALO_DOWN:
        return delay.h_down
    return delay.align


def header_lag(lane: int) -> int:
    return HALO_TO_HEADER if lane in HALO_LANES else MAIN_TO_HEADER


# ----------------------------------------------------------------------------
# Stimulus at the pins
# ----------------------------------------------------------------------------
async def release_reset(env: Env) -> int:
    """rst_n low for RESET_LOW cycles, then high. Returns the first cycle the block runs."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for monitor in env.monitors:
        monitor.reset()
    await env.cycles(RESET_LOW)
    dut.rst_n.value = 1
    return env.cycle + 2


async def write_across_reset(env: Env, address: int, value: int,
                             released=None) -> Tuple[int, int]:
    """A write whose access phase begins while rst_n is low and is held until PREADY.

    ``released(origin)`` is called as rst_n rises, with the first cycle the block
    will run. Returns that cycle and the cycle in which the write completed.
    """
    dut = env.dut
    transfer = PinTransfer(env, address, value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for monitor in env.monitors:
        monitor.reset()

    # setup phase, then an access phase that waits out the reset
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await env.cycles(RESET_LOW)
    dut.rst_n.value = 1
    origin = env.cycle + 2
    if released is not None:
        released(origin)

    # the bus is released in the cycle after the one that completed the write
    while not transfer.completions:
        await env.cycles(1)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    done, _, error = transfer.completions[0]
    assert not error, f"write of 0x{value:08x} to 0x{address:04x} refused"
    return origin, done


async def bcr_in(env: Env, cycle: int):
    """Drive ``bcr`` high for cycle ``cycle`` only."""
    await at_cycle(env, cycle - 1)
    await RisingEdge(env.dut.clk)
    env.dut.bcr.value = 1
    await RisingEdge(env.dut.clk)
    env.dut.bcr.value = 0


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def idle_model(cycles: int, bcr: Sequence[int] = (), writes: Sequence[SetupWrite] = ()):
    words = [[0] * frames.NUM_LANES] * cycles
    model = ChipModel(RESET_SETUP, {0: BankConfig()})
    return model.run(words, words, list(bcr), setup_writes=list(writes))


def stream_errors(record: PinRecord, origin: int, result, cycles: int, label: str,
                  since: Optional[Dict[int, int]] = None) -> List[str]:
    """Every output cycle of every lane against the model's frames.

    Before the first frame a lane is zero with out_valid low, and a cycle between
    frames carries a zero word with out_valid high. ``since`` gives per lane the
    first model cycle compared.
    """
    errors = []
    for lane in range(frames.NUM_OUT_LANES):
        lane_frames = [frame for frame in result.frames[lane]
                       if frame.header_cycle + frames.FRAME_WORDS <= cycles]
        if not lane_frames:
            errors.append(f"{label}, output lane {lane}: the model sends no frame")
            continue
        expected = {}
        for frame in lane_frames:
            for index, word in enumerate(frame.words):
                expected[frame.header_cycle + index] = (1, word)
        first = lane_frames[0].header_cycle
        start = (since or {}).get(lane, 0)
        wrong = []
        for cycle in range(start, lane_frames[-1].header_cycle + frames.FRAME_WORDS):
            want = expected.get(cycle, (0, 0) if cycle < first else (1, 0))
            seen = record.lane(lane, origin + cycle)
            if seen != want:
                wrong.append(f"cycle {cycle} valid {seen[0]} 0x{seen[1]:08x}, "
                             f"expected {want[0]} 0x{want[1]:08x}")
        if wrong:
            errors.append(f"{label}, output lane {lane}: {len(wrong)} cycles differ from the "
                          f"model, from {wrong[0]}")
    return errors


def header_errors(record: PinRecord, origin: int, expected: List[Tuple[int, int, int]],
                  label: str) -> List[str]:
    """(lane, model cycle, header word) of headers that the specification fixes."""
    errors = []
    for lane, cycle, word in expected:
        seen = record.lane(lane, origin + cycle)
        if seen != (1, word):
            errors.append(f"{label}, output lane {lane}, cycle {cycle} after reset: valid "
                          f"{seen[0]} 0x{seen[1]:08x}, expected 0x{word:08x}")
    return errors


def reset_header(lane: int, bx: int, degraded: int = 1) -> int:
    return header_word(bx, 0, RESET_TYPES[lane], degraded, 0)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def writes_at_release(dut):
    """DELAY and then ORBIT_LEN written by an access held across the reset, completing in the
    second cycle the block runs. The first schedule crossing keeps the reset values and the
    second takes the new ones (sections 5.3 and 5.4)."""
    env = Env(dut, seed=seed_of(MODULE, "writes_at_release"))
    record = PinRecord(dut)
    await env.start()
    env.add_sampler(record.sample)
    regs = env.regs
    errors = []

    # DELAY, with a RELEASE_PHASE wait of 7 cycles after the first schedule crossing
    origin, done = await write_across_reset(env, regs.REG_DELAY, NEW_DELAY.pack())
    await env.until(origin + RUN_CYCLES)
    label = "DELAY"
    assert origin == record.origin(), f"block runs from {record.origin()}, not {origin}"
    write = done - origin
    if write != 1:
        errors.append(f"{label} write completed in cycle {write} after reset, expected 1")
    result = idle_model(RUN_CYCLES, writes=[SetupWrite(cycle=write, delay=(
        NEW_DELAY.h_left, NEW_DELAY.h_down, NEW_DELAY.align, NEW_DELAY.phase))])
    errors += stream_errors(record, origin, result, RUN_CYCLES, label)
    second = PHASES + NEW_DELAY.phase
    expected = []
    for lane in range(frames.NUM_OUT_LANES):
        first_bx = -point_delay(lane, RESET_DELAY) % RESET_SETUP.orbit_len
        next_bx = (1 - point_delay(lane, NEW_DELAY)) % RESET_SETUP.orbit_len
        expected += [(lane, header_lag(lane), reset_header(lane, first_bx)),
                     (lane, second + header_lag(lane), reset_header(lane, next_bx))]
    errors += header_errors(record, origin, expected, label)

    # ORBIT_LEN, with the second schedule crossing reading modulo the new length
    origin, done = await write_across_reset(env, regs.REG_ORBIT_LEN, NEW_ORBIT)
    await env.until(origin + RUN_CYCLES)
    label = "ORBIT_LEN"
    assert origin == record.origin(), f"block runs from {record.origin()}, not {origin}"
    write = done - origin
    if write != 1:
        errors.append(f"{label} write completed in cycle {write} after reset, expected 1")
    result = idle_model(RUN_CYCLES, writes=[SetupWrite(cycle=write, orbit_len=NEW_ORBIT)])
    errors += stream_errors(record, origin, result, RUN_CYCLES, label)
    expected = []
    for lane in range(frames.NUM_OUT_LANES):
        delay = point_delay(lane, RESET_DELAY)
        expected.append((lane, header_lag(lane),
                         reset_header(lane, -delay % RESET_SETUP.orbit_len)))
        for crossing in (1, 2):
            expected.append((lane, PHASES * crossing + header_lag(lane),
                             reset_header(lane, (crossing - delay) % NEW_ORBIT)))
    errors += header_errors(record, origin, expected, label)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def bcr_at_release(dut):
    """A first BCR in the first cycle the block runs, with BCR_OFFSET 0: the crossing from
    reset is cut after three cycles, the restart reads BX IDs 3563, 3562 and 3560 again, and
    the 32 schedule crossings from it are degraded (section 5.1)."""
    env = Env(dut, seed=seed_of(MODULE, "bcr_at_release"))
    record = PinRecord(dut)
    await env.start()
    env.add_sampler(record.sample)
    regs = env.regs

    origin = await release_reset(env)
    await bcr_in(env, origin)
    cycles = BCR_EFFECT + PHASES * (BCR_DISTURB + RESET_SETUP.align + 3) + MAIN_TO_HEADER
    await env.until(origin + cycles)
    status = await env.read(regs.REG_STATUS)
    bcr_errors = await env.read(regs.REG_BCR_ERRORS)
    irq_status = await env.read(regs.REG_IRQ_STATUS)

    # the model from the restart's first crossing on, after the cut frames
    label = "BCR in the first cycle"
    assert origin == record.origin(), f"block runs from {record.origin()}, not {origin}"
    result = idle_model(cycles, bcr=[0])
    errors = []
    if result.timeline.jumps != [0] or result.timeline.bcr_errors:
        errors.append(f"{label}: model moves {result.timeline.jumps}, "
                      f"BCR errors {result.timeline.bcr_errors}")
    since = {lane: BCR_EFFECT + header_lag(lane) for lane in range(frames.NUM_OUT_LANES)}
    assert all(since[lane] > (RESTART_HALO_LAST if lane in HALO_LANES else RESTART_MAIN_LAST)
               for lane in since)
    errors += stream_errors(record, origin, result, cycles, label, since)

    # the restart's first crossing, and the last and first crossings around the window end
    expected = []
    for lane in range(frames.NUM_OUT_LANES):
        delay = point_delay(lane, RESET_DELAY)
        for crossing in (0, BCR_DISTURB - 1, BCR_DISTURB):
            cycle = BCR_EFFECT + PHASES * crossing + header_lag(lane)
            word = reset_header(lane, (crossing - delay) % RESET_SETUP.orbit_len,
                                int(crossing < BCR_DISTURB))
            expected.append((lane, cycle, word))
    errors += header_errors(record, origin, expected, label)

    synced = status >> regs.STATUS_BX_SYNCED_SHIFT & 1
    bcr_error = irq_status >> regs.IRQ_STATUS_BCR_ERROR_SHIFT & 1
    if (synced, bcr_errors, bcr_error) != (1, 0, 0):
        errors.append(f"{label}: BX_SYNCED {synced}, BCR_ERRORS {bcr_errors}, "
                      f"IRQ_STATUS.BCR_ERROR {bcr_error}, expected 1, 0 and 0")
    assert not errors, "\n".join(errors)


async def held_points_case(env: Env, offset: int, refused: int) -> List[str]:
    """A RELEASE_PHASE 9 write across the reset and a BCR whose restart lands in the wait, so
    the restarted crossing enters at offset 1 and the read points keep the values of the first
    schedule crossing (sections 5.3 and 5.4). One lane sends frames from the first cycle and
    locks just after the restart, so the window check of its third header (section 6.2) is
    made against those values. ``refused`` is the CNT_BX that the specification gives."""
    regs = env.regs
    record = PinRecord(env.dut)
    env.add_sampler(record.sample)

    # frames of the probe lane, numbered by the timer as the BCR leaves it
    words = [[0] * frames.NUM_LANES for _ in range(HELD_CYCLES)]
    valid = [[0] * frames.NUM_LANES for _ in range(HELD_CYCLES)]
    restart = HELD_BCR + BCR_EFFECT
    sent = []
    for index in range(HELD_FRAMES):
        cycle = PHASES * index
        bx = index
        if cycle >= restart:
            bx = (offset + (cycle - restart) // PHASES) % RESET_SETUP.orbit_len
        frame = build_frame(bx, PROBE_LANE, FT_TOWER, [0x01010101 * (index + 1)] * 8)
        sent.append((cycle, frame))
        for position, word in enumerate(frame):
            words[cycle + position][PROBE_LANE] = word
            valid[cycle + position][PROBE_LANE] = 1

    def place(origin: int):
        for cycle, frame in sent:
            env.serializer.place(PROBE_LANE, origin + cycle, frame)

    origin, done = await write_across_reset(env, regs.REG_DELAY, HELD_DELAY.pack(), place)
    await env.write(regs.REG_BCR_OFFSET, offset)
    assert env.cycle < origin + HELD_BCR, "BCR_OFFSET written too late"
    await bcr_in(env, origin + HELD_BCR)
    await env.until(origin + HELD_CYCLES)
    seen = [await env.read(env.lane_address(PROBE_LANE, getattr(regs, name)))
            for name in ("LANE_CNT_BX", "LANE_CNT_CRC", "LANE_CNT_LOCK_LOSS", "LANE_STATUS")]

    label = f"BCR_OFFSET {offset}"
    errors = []
    if origin != record.origin() or done - origin != 1:
        errors.append(f"{label}: block runs from {record.origin()}, DELAY write completed "
                      f"{done - origin} cycles after")
    setup = SetupConfig(bcr_offset=offset)
    model = ChipModel(setup, {0: BankConfig()})
    result = model.run(words, valid, [HELD_BCR], setup_writes=[SetupWrite(
        cycle=done - origin, delay=(HELD_DELAY.h_left, HELD_DELAY.h_down, HELD_DELAY.align,
                                    HELD_DELAY.phase))])
    trace = result.traces[PROBE_LANE]
    last = HELD_CYCLES - 1
    want = [counter_value(trace.bx_events, [], last), counter_value(trace.crc_events, [], last),
            counter_value(trace.lock_events, [], last),
            (status_value(trace, last) << 16) | trace.state[last]]
    seen[3] &= 0xFFFF0003
    if seen[0] != refused:
        errors.append(f"{label}: CNT_BX {seen[0]}, expected {refused} from the window check "
                      f"against BX ID 3560")
    if seen != want:
        errors.append(f"{label}: CNT_BX, CNT_CRC, CNT_LOCK_LOSS, LANE_STATUS {seen}, model "
                      f"{want}")

    # the third header is the one checked against the first crossing's points
    checked = [frame for frame in trace.frames if frame.header_cycle == 2 * PHASES]
    if not checked:
        errors.append(f"{label}: the model takes no header in cycle {2 * PHASES}")
    else:
        main_bx = result.timeline.main_bx[2 * PHASES + 2]
        env.dut._log.info(f"{label}: header BX {checked[0].bx} checked against main point "
                          f"{main_bx}, distance {checked[0].distance}, accepted "
                          f"{checked[0].accepted}, lane counters {seen}")
    return errors


@cocotb.test()
async def held_points_at_release(dut):
    """The first crossing's read points held past a BCR restart, seen at a receiver. With
    BCR_OFFSET 3562 the third header passes the window check at distance 2 from BX ID 3560,
    and with BCR_OFFSET 100 it fails at distance 104."""
    env = Env(dut, seed=seed_of(MODULE, "held_points_at_release"))
    await env.start()
    errors = []
    for offset, refused in ((3562, 0), (100, 1)):
        errors += await held_points_case(env, offset, refused)
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["writes_at_release", "bcr_at_release", "held_points_at_release"]


@pytest.mark.parametrize("testcase", TESTS)
def test_first_crossing_writes(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

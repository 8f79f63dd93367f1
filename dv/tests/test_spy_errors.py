# ============================================================================
# test_spy_errors.py : playback of kept CRC words and valid gaps
# ============================================================================
from typing import Dict, List, Set

import cocotb
import numpy as np
import pytest

import sim
from model import frames, spy
from model.frames import Mode, OutLane
from tb import spy as access
from tb.spy import PLAYBACK, Pins, local_bx, local_phase, started
from tb.cases import seed_of

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
SHADOW_BASE     = 0x1000
BK_LANE_ENABLE  = 0x008
TOWER_LANES     = 16
TOWER_MASK      = (1 << TOWER_LANES) - 1
LATENCY         = 12
SYNC_LOCKED     = 2
COUNTER_CLEAR   = 1 << 4
GAP_ENABLE      = 1 << 31
FRAMES          = spy.PLAY_ROWS // frames.FRAME_WORDS

# rows of the pattern loop at which counters are cleared, read and switched,
# away from every frame that the tests spoil
QUIET_ROW       = 150
RELOCKED_ROW    = 200


def pattern(rng) -> Dict[int, List[int]]:
    """25 frames per tower lane with a stale BX ID and a correct CRC word."""
    words = {lane: [] for lane in range(TOWER_LANES)}
    for _ in range(FRAMES):
        for lane in range(TOWER_LANES):
            payload = [int(word) for word in rng.integers(0, 1 << 32, size=8)]
            frame = frames.Frame(bx=0x7A5, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                                 payload=payload)
            words[lane] += frame.words()
    return words


async def start_playback(env, pins: Pins, stored) -> int:
    """Load the pattern, run ECAL mode on the tower lanes and start playback.

    Returns the cycle in which row 0 is first presented.
    """
    regs = env.regs
    await access.store_pattern(env, stored, spy.PLAY_ROWS)
    for lane in range(TOWER_LANES):
        await env.set_lane_latency(lane, LATENCY)
    await env.write(SHADOW_BASE + BK_LANE_ENABLE, TOWER_MASK)
    crossing, _ = env.timeline.locate(env.cycle)
    await env.write(regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
    await env.write(regs.REG_CONTROL, 1)
    await env.write(regs.REG_SPY_INJECT, TOWER_MASK)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    return spy.first_play_cycle(pins.last_write(regs.REG_SPY_CTRL), local_phase(env))


def row_cycle(first: int, loop: int, row: int) -> int:
    return first + loop * spy.PLAY_ROWS + row


def frame_bx(env, first: int, loop: int, index: int) -> int:
    return spy.pattern_bx(first, index, local_bx(env), local_phase(env), LATENCY,
                          env.timeline.orbit, loop)


async def at_row(env, first: int, row: int) -> int:
    """Wait for the next cycle that presents ``row``. Returns its loop."""
    loop = max(0, -(-(env.cycle - row_cycle(first, 0, row)) // spy.PLAY_ROWS))
    await env.until(row_cycle(first, loop, row))
    return loop


async def check_locked(env):
    for lane in range(TOWER_LANES):
        status = await env.read(env.lane_address(lane, env.regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked on the pattern: 0x{status:08x}"


async def count_two_loops(env, first: int) -> int:
    """Lock on the pattern, clear the counters at QUIET_ROW and let two loops play.

    Returns the loop of the clear.
    """
    await env.until(row_cycle(first, 2, 0))
    await check_locked(env)
    loop = await at_row(env, first, QUIET_ROW)
    await env.write(env.regs.REG_CONTROL, COUNTER_CLEAR)
    await env.until(row_cycle(first, loop + 2, QUIET_ROW))
    return loop


async def read_counter(env, lane: int, counter: int) -> int:
    return await env.read(env.lane_address(lane, counter))


def check_degraded(env, first: int, loops: range, bad: Set[tuple], errors: list) -> tuple:
    """Compare the degraded bit of the maxima frame of every pattern frame in ``loops``.

    ``bad`` holds the (loop, frame) pairs the specification flags. Each pattern
    frame must give exactly one maxima frame. Returns the number of frames
    compared and how many of them were expected degraded.
    """
    expected = {}
    for loop in loops:
        for index in range(FRAMES):
            expected[frame_bx(env, first, loop, index)] = (loop, index)
    if len(expected) != len(loops) * FRAMES:
        errors.append(f"{len(loops) * FRAMES} pattern frames share {len(expected)} BX IDs")
    seen = {}
    flagged_count = 0
    for item in env.monitors[OutLane.MAXIMA].frames:
        if item.cycle < row_cycle(first, loops.start, 0) or item.frame.bx not in expected:
            continue
        place = expected[item.frame.bx]
        flagged = place in bad
        seen[place] = seen.get(place, 0) + 1
        flagged_count += flagged
        if bool(item.frame.degraded) != flagged and len(errors) < 8:
            errors.append(f"loop {place[0]} frame {place[1]} (BX {item.frame.bx}): degraded "
                          f"{item.frame.degraded}, expected {int(flagged)}")

    # one maxima frame per pattern frame, none lost or sent twice
    missing = sorted(place for place in expected.values() if place not in seen)
    repeated = sorted(place for place, count in seen.items() if count > 1)
    if missing:
        errors.append(f"no maxima frame for {len(missing)} (loop, frame) pairs: {missing[:6]}")
    if repeated:
        errors.append(f"more than one maxima frame for (loop, frame) {repeated[:6]}")
    return sum(seen.values()), flagged_count


# ----------------------------------------------------------------------------
# Kept CRC words
# ----------------------------------------------------------------------------
@cocotb.test()
async def kept_crc_errors(dut):
    """Stored CRC errors replay under SPY_CRC_KEEP, and correct stored CRCs still pass."""
    seed = seed_of("test_spy_errors", "kept_crc_errors")
    env = await started(dut, seed)
    regs = env.regs
    rng = np.random.default_rng(seed)
    pins = Pins(keep=False).attach(env)
    stored = pattern(rng)

    # two lower-half errors on lane 5 and an upper-half one on lane 9
    spoiled = {(5, 4): 0x0100, (5, 12): 0x8001, (9, 20): 0x0001_0000}
    for (lane, index), mask in spoiled.items():
        stored[lane][index * frames.FRAME_WORDS + frames.FRAME_WORDS - 1] ^= mask

    await env.write(regs.REG_SPY_CRC_KEEP, TOWER_MASK)
    assert await env.read(regs.REG_SPY_CRC_KEEP) == TOWER_MASK
    first = await start_playback(env, pins, stored)

    loop = await count_two_loops(env, first)
    await env.write(regs.REG_SPY_CRC_KEEP, 0)
    switched = pins.last_write(regs.REG_SPY_CRC_KEEP)
    await env.until(row_cycle(first, loop + 4, QUIET_ROW))

    # regenerated CRC words from the switch on add nothing
    for lane in range(TOWER_LANES):
        count = await read_counter(env, lane, regs.LANE_CNT_CRC)
        expected = 2 * sum(1 for (bad_lane, _) in spoiled if bad_lane == lane)
        assert count == expected, f"lane {lane}: CNT_CRC {count}, expected {expected}"
        assert await read_counter(env, lane, regs.LANE_CNT_BX) == 0, f"lane {lane}: CNT_BX"

    # the crossings of spoiled frames are degraded until the switch, and only those
    bad = {(loop_number, index) for loop_number in range(2, loop + 5)
           for (_, index) in spoiled
           if row_cycle(first, loop_number, index * frames.FRAME_WORDS + 9) < switched}
    errors = []
    compared, flagged = check_degraded(env, first, range(2, loop + 4), bad, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 3 * FRAMES, f"{compared} maxima frames compared"
    assert flagged >= 2 * len(spoiled), f"{flagged} spoiled crossings compared"


# ----------------------------------------------------------------------------
# Valid gaps
# ----------------------------------------------------------------------------
@cocotb.test()
async def valid_gaps(dut):
    """A gap in a payload counts a CRC error, and a gap over four headers a loss of lock."""
    seed = seed_of("test_spy_errors", "valid_gaps")
    env = await started(dut, seed)
    regs = env.regs
    rng = np.random.default_rng(seed)
    pins = Pins(keep=False).attach(env)
    stored = pattern(rng)
    lane = 7

    # payload word 4 of frame 8
    word_gap = GAP_ENABLE | lane << 16 | 84 << 8 | 84
    await env.write(regs.REG_SPY_GAP, word_gap)
    assert await env.read(regs.REG_SPY_GAP) == word_gap
    first = await start_playback(env, pins, stored)

    loop = await count_two_loops(env, first)
    assert await read_counter(env, lane, regs.LANE_CNT_CRC) == 2
    assert await read_counter(env, lane, regs.LANE_CNT_LOCK_LOSS) == 0
    for other in range(TOWER_LANES):
        if other != lane:
            assert await read_counter(env, other, regs.LANE_CNT_CRC) == 0, f"lane {other}"

    # headers of frames 10 to 13
    header_gap = GAP_ENABLE | lane << 16 | 139 << 8 | 100
    await env.write(regs.REG_SPY_GAP, header_gap)
    switched = pins.last_write(regs.REG_SPY_GAP)
    await env.write(regs.REG_CONTROL, COUNTER_CLEAR)
    await env.until(row_cycle(first, loop + 4, RELOCKED_ROW))
    assert await read_counter(env, lane, regs.LANE_CNT_LOCK_LOSS) == 2
    assert await read_counter(env, lane, regs.LANE_CNT_CRC) == 0
    assert await read_counter(env, lane, regs.LANE_CNT_BX) == 0
    status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
    assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked again: 0x{status:08x}"

    # frame 8 before the switch, frames 10 to 15 after it: four missed and two confirming
    bad = set()
    for loop_number in range(2, loop + 5):
        if row_cycle(first, loop_number, 84) < switched:
            bad.add((loop_number, 8))
        if row_cycle(first, loop_number, 100) > switched:
            bad |= {(loop_number, index) for index in range(10, 16)}
    errors = []
    compared, flagged = check_degraded(env, first, range(2, loop + 4), bad, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 3 * FRAMES, f"{compared} maxima frames compared"
    assert flagged >= 8, f"{flagged} crossings with a gap compared"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "kept_crc_errors",
    "valid_gaps",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_spy_errors(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

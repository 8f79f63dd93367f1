# ============================================================================
# test_monitor_degraded.py : degraded crossings in the occupancy counts
# ============================================================================
from typing import Dict, List, Set

import cocotb
import numpy as np
import pytest

import sim
from model import frames, spy
from model.frames import OutLane
from tb.cases import seed_of
from tb.env import MAIN_TO_HEADER
from tb.serializer import Fault
from tb.spy import CLEAR, SNAPSHOT, Pins
from test_monitor import (BK_LANE_ENABLE, SHADOW_BASE, THRESHOLD_DELAY, TOWER_LANES, check, crossings_seen,
                          explain, measure, started)

BK_PID_LUT0   = 0x300
WINDOW        = 20 * frames.PHASES
RELEASE_FAULT = [(5, 6), (5, 7), (12, 9)]


def frames_in(env, lane: int, first: int, last: int):
    """Frames of an output lane whose header leaves in cycles first to last."""
    return [item for item in env.monitors[lane].frames if first <= item.cycle <= last]


def skipping(seen, degraded_headers: Set[int]):
    """The same crossings, with the degraded ones adding nothing."""
    return [(header, [0] * frames.NUM_BLOCKS if header in degraded_headers else hits)
            for header, hits in seen]


async def measured(env, threshold: int):
    """One measurement of WINDOW cycles at ``threshold``, started by a clear."""
    pins = Pins(keep=False).attach(env)
    await env.write(env.regs.REG_MON_THRESHOLD, threshold)
    await env.cycles(THRESHOLD_DELAY)
    results = await measure(env, pins, [(CLEAR, 1), (SNAPSHOT, WINDOW)])
    await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)
    return results


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def degraded_at_release_counted(dut):
    """CRC faults degrade three crossings, which count with the failed columns as zero."""
    seed = seed_of("test_monitor_degraded", "degraded_at_release_counted")
    rng = np.random.default_rng(seed)
    images = {}
    env = await started(dut, seed, rng, images)
    threshold = 1

    # faults land well inside the window, after the clear's and before the snapshot's span
    zeroed: Dict[int, Set[int]] = {}
    now, _ = env.timeline.locate(env.cycle)
    for lane, offset in RELEASE_FAULT:
        env.serializer.inject(lane, now + offset, Fault.crc())
        zeroed.setdefault(now + offset, set()).add(lane)
    results = await measured(env, threshold)
    clear_cycle, snapshot_cycle, counts = results[0][1], results[1][1], results[1][2]

    seen = crossings_seen(env, images, lambda header: threshold, zeroed)
    errors: List[str] = []
    assert check(seen, results, errors) == 1
    assert not errors, "\n".join(errors)

    # the faults degraded exactly their crossings, inside the measurement
    by_bx = {env.timeline.bx(crossing): crossing for crossing in images}
    window = frames_in(env, OutLane.MAXIMA, clear_cycle, snapshot_cycle + MAIN_TO_HEADER)
    degraded = {item.cycle: by_bx[item.frame.bx] for item in window if item.frame.degraded}
    assert sorted(degraded.values()) == sorted(zeroed), (degraded, zeroed)

    # neither skipping the crossings nor counting the towers as sent explains the counts
    for crossing in zeroed:
        towers = np.array(images[crossing])
        lost = [int((towers[:spy.OWN_ROWS, lane] >= threshold).sum()) for lane in zeroed[crossing]]
        assert all(lost), (crossing, lost)
    assert not explain(skipping(seen, set(degraded)), clear_cycle, snapshot_cycle, counts)
    as_sent = crossings_seen(env, images, lambda header: threshold,
                             {crossing: set() for crossing in zeroed})
    assert not explain(as_sent, clear_cycle, snapshot_cycle, counts)


@cocotb.test()
async def parity_degraded_counted(dut):
    """A PID LUT parity error degrades every crossing, which all count as released."""
    seed = seed_of("test_monitor_degraded", "parity_degraded_counted")
    rng = np.random.default_rng(seed)
    images = {}
    env = await started(dut, seed, rng, images)
    regs = env.regs
    threshold = 20

    # bank 0 gets the tower lanes and a PID LUT word stored with bad parity
    for _ in range(100):
        if await env.read(regs.REG_STATUS) & (1 << regs.STATUS_SHADOW_FREE_SHIFT):
            break
        await env.cycles(frames.PHASES)
    else:
        raise AssertionError("shadow bank never became free")
    await env.write(SHADOW_BASE + BK_LANE_ENABLE, (1 << TOWER_LANES) - 1)
    await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_PARITY_INJECT_SHIFT)
    await env.write(SHADOW_BASE + BK_PID_LUT0, 0)
    assert not await env.read(regs.REG_STATUS) & (1 << regs.STATUS_PARITY_INJECT_SHIFT)
    commit, _ = env.timeline.locate(env.cycle)
    commit += 3
    await env.write(regs.REG_COMMIT_BX, env.timeline.bx(commit))
    await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
    await env.until(env.timeline.start(commit + 8) + MAIN_TO_HEADER)
    status = await env.read(regs.REG_STATUS)
    assert (status & regs.STATUS_EPOCH_MASK) >> regs.STATUS_EPOCH_SHIFT == 2, hex(status)

    results = await measured(env, threshold)
    clear_cycle, snapshot_cycle, counts = results[0][1], results[1][1], results[1][2]
    parity = await env.read(regs.REG_PARITY_STATUS)
    assert parity & regs.PARITY_STATUS_VALID_MASK, hex(parity)
    assert (parity & regs.PARITY_STATUS_LUT_MASK) >> regs.PARITY_STATUS_LUT_SHIFT == 0, hex(parity)
    assert (parity & regs.PARITY_STATUS_BANK_MASK) >> regs.PARITY_STATUS_BANK_SHIFT == 0, hex(parity)

    # the two banks differ in the PID LUT word alone, so the parity error is the only cause
    maxima = env.monitors[OutLane.MAXIMA].frames
    before = [item for item in maxima if item.frame.epoch == 1]
    window = frames_in(env, OutLane.MAXIMA, clear_cycle, snapshot_cycle + MAIN_TO_HEADER)
    assert before and not any(item.frame.degraded for item in before)
    assert len(window) >= WINDOW // frames.PHASES
    assert all(item.frame.degraded and item.frame.epoch == 2 for item in window)

    late = {crossing: set() for crossing in images if crossing >= commit}
    seen = crossings_seen(env, images, lambda header: threshold, late)
    errors: List[str] = []
    assert check(seen, results, errors) == 1
    assert not errors, "\n".join(errors)
    assert all(counts), counts
    headers = {header for header, _ in seen}
    assert not explain(skipping(seen, headers), clear_cycle, snapshot_cycle, counts)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "degraded_at_release_counted",
    "parity_degraded_counted",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_monitor_degraded(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_spy_unmarked.py : playback of frames without a marker
# ============================================================================
import cocotb
import numpy as np
import pytest

import sim
from model import frames, spy
from model.frames import OutLane
from model.lanepath import MARKER
from test_monitor import started
from tb.cases import seed_of

LANE           = 5
SYNC_HUNT      = 0
SYNC_LOCKED    = 2
LOSS_CROSSINGS = 8
PLAY_CHECK     = 4 * spy.PLAY_ROWS


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def unwritten_rows_drop_lock(dut):
    """A lane replaced by rows never written plays zero words, so it loses lock.

    The played words carry no marker and are played as stored. The receiver
    misses its headers, returns to hunt with one lock loss counted, and the
    crossings that use the lane are degraded. Clearing PLAYBACK gives the
    lane back its PHY frames, and it locks again.
    """
    seed = seed_of("test_spy_unmarked", "unwritten_rows_drop_lock")
    rng = np.random.default_rng(seed)
    env = await started(dut, seed=seed, rng=rng, images={})
    regs = env.regs
    status_address = env.lane_address(LANE, regs.LANE_STATUS)
    loss_address = env.lane_address(LANE, regs.LANE_CNT_LOCK_LOSS)
    assert await env.read(status_address) & regs.LANE_STATUS_SYNC_MASK == SYNC_LOCKED
    losses = await env.read(loss_address)

    await env.write(regs.REG_SPY_INJECT, 1 << LANE)
    await env.write(regs.REG_SPY_CTRL, regs.SPY_CTRL_PLAYBACK_MASK)
    start = env.cycle
    played = spy.play_lane([0] * spy.PLAY_ROWS, start, PLAY_CHECK,
                           lambda cycle: 0, lambda cycle: 0, 0, env.timeline.orbit)
    assert not any(word >> 25 == MARKER for word in played.values())

    await env.cycles(LOSS_CROSSINGS * frames.PHASES)
    status = await env.read(status_address)
    assert status & regs.LANE_STATUS_SYNC_MASK == SYNC_HUNT, f"LANE_STATUS 0x{status:08x}"
    assert await env.read(loss_address) == losses + 1
    hunted = env.cycle
    await env.cycles(6 * frames.PHASES)
    late = env.monitors[OutLane.MAXIMA].since(hunted)
    assert late and all(item.frame.degraded for item in late), \
        f"maxima frames while the lane hunts: {[item.frame.degraded for item in late]}"

    # back to the PHY frames
    await env.write(regs.REG_SPY_CTRL, 0)
    await env.cycles(LOSS_CROSSINGS * frames.PHASES)
    status = await env.read(status_address)
    assert status & regs.LANE_STATUS_SYNC_MASK == SYNC_LOCKED, f"LANE_STATUS 0x{status:08x}"
    relocked = env.cycle + 6 * frames.PHASES
    await env.cycles(12 * frames.PHASES)
    clean = env.monitors[OutLane.MAXIMA].since(relocked)
    assert clean and not any(item.frame.degraded for item in clean)
    assert not env.monitor_errors(), env.monitor_errors()[:4]


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["unwritten_rows_drop_lock"])
def test_spy_unmarked(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

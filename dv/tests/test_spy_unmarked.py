# ============================================================================
# test_spy_unmarked.py : playback of frames without a marker
# ============================================================================
import cocotb
import numpy as np
import pytest

import sim
from model import frames, spy
from model.frames import OutLane
from test_monitor import LATENCY, started
from tb.cases import seed_of
from tb.spy import Pins, local_bx, local_phase

LANE            = 5
SYNC_HUNT       = 0
SYNC_LOCKED     = 2
LOSS_CROSSINGS  = 8
WATCH_CROSSINGS = 6


def watch_lane(env, lane: int) -> dict:
    """Select, valid and word that the spy presents to one receiver, per cycle."""
    dut = env.dut
    presented = {}

    # The played words meet the receiver after its pin flop, so they are
    # filed under the cycle before, in which the pins they replace were seen.
    def sample(cycle):
        word = (dut.spy_play_data.value.to_unsigned() >> 32 * lane) & frames.WORD_MASK
        presented[cycle - 1] = (int(dut.spy_play_sel.value) >> lane & 1,
                                int(dut.spy_play_valid.value) >> lane & 1, word)

    env.add_sampler(sample)
    return presented


def misplayed(presented: dict, played: dict) -> list:
    """Cycles whose presented (select, valid, word) is not (1, 1, played word)."""
    return [(cycle, presented.get(cycle)) for cycle, word in sorted(played.items())
            if presented.get(cycle) != (1, 1, word)]


def whole_crossings(frames_seen: list, count: int, what: str):
    """One maxima frame per crossing, the last one possibly still being sent."""
    assert len(frames_seen) >= count - 1, (f"{len(frames_seen)} maxima frames {what} in "
                                           f"{count} crossings")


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
    pins = Pins(keep=False).attach(env)
    presented = watch_lane(env, LANE)

    await env.write(regs.REG_SPY_INJECT, 1 << LANE)
    await env.write(regs.REG_SPY_CTRL, regs.SPY_CTRL_PLAYBACK_MASK)
    first = spy.first_play_cycle(pins.last_write(regs.REG_SPY_CTRL), local_phase(env))

    await env.cycles(LOSS_CROSSINGS * frames.PHASES)
    status = await env.read(status_address)
    assert status & regs.LANE_STATUS_SYNC_MASK == SYNC_HUNT, f"LANE_STATUS 0x{status:08x}"
    assert await env.read(loss_address) == losses + 1
    hunted = env.cycle
    await env.cycles(WATCH_CROSSINGS * frames.PHASES)
    late = env.monitors[OutLane.MAXIMA].since(hunted)
    whole_crossings(late, WATCH_CROSSINGS, "while the lane hunts")
    assert all(item.frame.degraded for item in late), \
        f"maxima frames while the lane hunts: {[item.frame.degraded for item in late]}"

    # back to the PHY frames
    await env.write(regs.REG_SPY_CTRL, 0)
    stopped = pins.last_write(regs.REG_SPY_CTRL)

    # rows never written play as zero words with phy_valid high, and no marker is added
    played = spy.play_lane([0] * spy.PLAY_ROWS, first, stopped + 1 - first, local_bx(env),
                           local_phase(env), LATENCY, env.timeline.orbit)
    wrong = misplayed(presented, played)
    assert len(played) > LOSS_CROSSINGS * frames.PHASES, f"{len(played)} cycles played"
    assert not wrong, f"(select, valid, word) presented to lane {LANE}: {wrong[:4]}"
    await env.cycles(2)
    assert not presented[stopped + 1][0], f"lane {LANE} still played after the clear"

    await env.cycles(LOSS_CROSSINGS * frames.PHASES)
    status = await env.read(status_address)
    assert status & regs.LANE_STATUS_SYNC_MASK == SYNC_LOCKED, f"LANE_STATUS 0x{status:08x}"
    relocked = env.cycle + WATCH_CROSSINGS * frames.PHASES
    await env.cycles(2 * WATCH_CROSSINGS * frames.PHASES)
    clean = env.monitors[OutLane.MAXIMA].since(relocked)
    whole_crossings(clean, WATCH_CROSSINGS, "after the lane locked again")
    assert not any(item.frame.degraded for item in clean)
    assert not env.monitor_errors(), env.monitor_errors()[:4]


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["unwritten_rows_drop_lock"])
def test_spy_unmarked(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_spy_smoke.py : spy capture, playback and monitor directed checks
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import sim
from model import frames
from model.frames import FrameType, Mode, OutLane
from tb.cases import playback_towers, seed_of
from tb.spy import (CAPTURE, CAPTURING, CLEAR, PLAYBACK, PLAYING, SNAPSHOT, TRIGGERED, WRAPPED,
                    read_row, started, write_row)

# ----------------------------------------------------------------------------
# Values from the interface specification
# ----------------------------------------------------------------------------
ROWS            = 256
PLAY_ROWS       = 250
OUTPUT_RAM      = 3
SYNC_LOCKED     = 2
SHADOW_BASE     = 0x1000
BK_LANE_ENABLE  = 0x008
TOWER_LANES     = 16
POST            = 100
SAMPLED_ROWS    = 12


def cycle_word(cycle: int, lane: int) -> int:
    return ((cycle & 0x7FFFFFF) << 5) | lane


# ----------------------------------------------------------------------------
# Capture and readout
# ----------------------------------------------------------------------------
@cocotb.test()
async def capture_window(dut):
    """A capture stops POST cycles after the trigger and reads back the pins it saw."""
    seed = seed_of("test_spy_smoke", "capture_window")
    env = await started(dut, seed)
    regs = env.regs
    pins = {}

    async def drive():
        while True:
            await RisingEdge(dut.clk)
            cycle = env.cycle
            dut.phy_data.value = sum(cycle_word(cycle, lane) << (32 * lane)
                                     for lane in range(frames.NUM_LANES))

    # the driver can run before the cycle count moves, so rows are matched by label
    def sample(cycle):
        phy = dut.phy_data.value.to_unsigned()
        pins[(phy & frames.WORD_MASK) >> 5] = (cycle, phy, dut.out_data.value.to_unsigned())

    cocotb.start_soon(drive())
    env.add_sampler(sample)

    crossing, _ = env.timeline.locate(env.cycle)
    trigger = env.timeline.bx(crossing + 40)
    await env.write(regs.REG_SPY_TRIGGER_BX, trigger)
    await env.write(regs.REG_SPY_POST, POST)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.write(regs.REG_SPY_ADDR, 0, error=True)
    await env.write(regs.REG_SPY_CTRL, CAPTURE | PLAYBACK, error=True)

    for _ in range(100):
        status = await env.read(regs.REG_SPY_STATUS)
        if status & TRIGGERED:
            break
        await env.cycles(20)
    assert status & (CAPTURING | TRIGGERED | WRAPPED | PLAYING) == TRIGGERED | WRAPPED, \
        f"status 0x{status:08x}"
    end = (status >> 16) & 0xFF
    start = (status >> 8) & 0xFF
    assert start == (end + 1) % ROWS, f"START {start}, END {end}"
    assert await env.read(regs.REG_SPY_CTRL) == 0

    last_label = ((await read_row(env, 0, end)) & frames.WORD_MASK) >> 5
    trigger_cycle = pins[last_label - POST][0]
    trigger_at, phase = env.timeline.locate(trigger_cycle)
    assert env.timeline.bx(trigger_at) == trigger and phase == 0, \
        f"trigger row holds cycle {trigger_cycle}, BX {env.timeline.bx(trigger_at)} phase {phase}"

    rng = np.random.default_rng(seed)
    rows = {start, end, (end - POST) % ROWS} | set(int(row) for row in rng.integers(0, ROWS, SAMPLED_ROWS))
    for row in sorted(rows):
        cycle, phy, out = pins[last_label - (end - row) % ROWS]
        for ram in range(3):
            seen = await read_row(env, ram, row)
            expected = (phy >> (256 * ram)) & ((1 << 256) - 1)
            assert seen == expected, f"input RAM {ram} row {row}: cycle {cycle} not captured"
        seen = await read_row(env, OUTPUT_RAM, row)
        assert seen == out, f"output RAM row {row}: 0x{seen:x}, pins 0x{out:x}"


@cocotb.test()
async def capture_without_trigger(dut):
    """A trigger that never comes leaves a ring, which a write of CAPTURE = 0 stops."""
    env = await started(dut, seed_of("test_spy_smoke", "capture_without_trigger"))
    regs = env.regs
    labels = {}

    async def drive():
        label = 0
        while True:
            await RisingEdge(dut.clk)
            label += 1
            dut.phy_data.value = sum(cycle_word(label, lane) << (32 * lane)
                                     for lane in range(frames.NUM_LANES))

    cocotb.start_soon(drive())
    await env.write(regs.REG_SPY_TRIGGER_BX, 4000)
    await env.write(regs.REG_SPY_DATA0 + 12, 0x5A5A0003)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.cycles(300)
    status = await env.read(regs.REG_SPY_STATUS)
    assert status & (CAPTURING | TRIGGERED | WRAPPED) == CAPTURING | WRAPPED, f"status 0x{status:08x}"
    await env.write(regs.REG_SPY_CTRL, PLAYBACK, error=True)
    await env.write(regs.REG_SPY_DATA0 + 12, 0, error=True)
    assert await env.read(regs.REG_SPY_DATA0 + 12) == 0x5A5A0003

    await env.write(regs.REG_SPY_CTRL, 0)
    status = await env.read(regs.REG_SPY_STATUS)
    assert status & (CAPTURING | TRIGGERED | WRAPPED) == WRAPPED, f"status 0x{status:08x}"
    start, end = (status >> 8) & 0xFF, (status >> 16) & 0xFF
    assert start == (end + 1) % ROWS, f"START {start}, END {end}"
    for ram in range(3):
        first = ((await read_row(env, ram, start)) & frames.WORD_MASK) >> 5
        last = ((await read_row(env, ram, end)) & frames.WORD_MASK) >> 5
        assert last - first == ROWS - 1, f"RAM {ram}: rows {start} to {end} hold {first} to {last}"


@cocotb.test()
async def reset_in_capture(dut):
    """A reset in mid-capture clears the spy state, and every row then reads as zero."""
    env = await started(dut, seed_of("test_spy_smoke", "reset_in_capture"))
    regs = env.regs
    dut.phy_data.value = (1 << (32 * frames.NUM_LANES)) - 1
    await env.write(regs.REG_SPY_POST, 5)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.cycles(50)
    await env.write(regs.REG_SPY_ADDR, 3, error=True)
    await env.write(regs.REG_SPY_CTRL, 0)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.cycles(20)

    await env.reset()
    for address in (regs.REG_SPY_CTRL, regs.REG_SPY_STATUS, regs.REG_SPY_POST, regs.REG_SPY_ADDR):
        assert await env.read(address) == 0, f"0x{address:03x} not at its reset value"
    for ram in range(4):
        for row in (0, 3, 10):
            assert await read_row(env, ram, row) == 0, f"RAM {ram} row {row} read before a write"


@cocotb.test()
async def reset_in_playback(dut):
    """A reset in mid-playback hands every lane back to its PHY input."""
    env = await started(dut, seed_of("test_spy_smoke", "reset_in_playback"))
    regs = env.regs
    await env.write(regs.REG_SPY_INJECT, (1 << frames.NUM_LANES) - 1)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    await env.cycles(30)
    assert await env.read(regs.REG_SPY_STATUS) & PLAYING

    await env.reset()
    for address in (regs.REG_SPY_CTRL, regs.REG_SPY_STATUS, regs.REG_SPY_INJECT):
        assert await env.read(address) == 0, f"0x{address:03x} not at its reset value"

    env.serializer.setup_mode(Mode.ECAL)
    lanes = frames.used_lanes(Mode.ECAL)
    await env.bcr()
    env.serializer.start(0)
    await env.cycles(20 * frames.PHASES)
    for lane in lanes:
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane}: status 0x{status:08x} after the reset"


# ----------------------------------------------------------------------------
# Playback and monitor
# ----------------------------------------------------------------------------
def tower_pattern(image):
    """The 25 frames per lane of one tower image, BX ID and CRC left wrong."""
    lanes = []
    for lane in range(TOWER_LANES):
        payload = frames.tower_payload([int(value) for value in image[lane]])
        frame = frames.Frame(bx=0x123, lane_id=lane, ftype=FrameType.TOWER, payload=payload)
        words = frame.words()
        words[-1] = 0xBAD
        lanes.append(words * (PLAY_ROWS // frames.FRAME_WORDS))
    return image, lanes


@cocotb.test()
async def playback_and_monitor(dut):
    """Replayed tower frames lock every injected lane and feed the monitor."""
    env = await started(dut, seed_of("test_spy_smoke", "playback_and_monitor"))
    regs = env.regs
    image, lanes = tower_pattern(playback_towers("monitor_towers"))
    threshold = 100

    for row in range(PLAY_ROWS):
        for ram in range(2):
            value = sum(lanes[8 * ram + lane][row] << (32 * lane) for lane in range(8))
            await write_row(env, ram, row, value)
    assert await read_row(env, 1, 10) == sum(lanes[8 + lane][10] << (32 * lane) for lane in range(8))

    for lane in range(TOWER_LANES):
        await env.set_lane_latency(lane, lane % 10)
    await env.write(SHADOW_BASE + BK_LANE_ENABLE, (1 << TOWER_LANES) - 1)
    crossing, _ = env.timeline.locate(env.cycle)
    await env.write(regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
    await env.write(regs.REG_CONTROL, 1)

    await env.write(regs.REG_SPY_INJECT, (1 << TOWER_LANES) - 1)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    await env.write(regs.REG_SPY_DATA0, 0, error=True)
    await env.cycles(40 * frames.PHASES)

    for lane in range(TOWER_LANES):
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane}: status 0x{status:08x}"
        await env.write(env.lane_address(lane, regs.LANE_CNT_CRC), 0)
        await env.write(env.lane_address(lane, regs.LANE_CNT_BX), 0)

    await env.write(regs.REG_MON_THRESHOLD, threshold)
    await env.cycles(20)
    await env.write(regs.REG_MON_CTRL, CLEAR)
    await env.cycles(30 * frames.PHASES)
    await env.write(regs.REG_MON_CTRL, SNAPSHOT)

    for lane in range(TOWER_LANES):
        for counter in ("LANE_CNT_CRC", "LANE_CNT_BX"):
            value = await env.read(env.lane_address(lane, getattr(regs, counter)))
            assert value == 0, f"lane {lane}: {counter} {value}"

    status = await env.read(regs.REG_SPY_STATUS)
    assert status & PLAYING, f"status 0x{status:08x}"

    hits = image >= threshold
    per_block = [int(hits[8 * (block % 2):8 * (block % 2) + 8, 8 * (block // 2):8 * (block // 2) + 8].sum())
                 for block in range(frames.NUM_BLOCKS)]
    counts = [await env.read(regs.REG_MON_COUNT0 + 4 * block) for block in range(frames.NUM_BLOCKS)]
    crossings = counts[0] // per_block[0]
    assert 25 <= crossings <= 32, f"counts {counts} for {per_block} per crossing"
    assert counts == [crossings * value for value in per_block], \
        f"counts {counts}, per crossing {per_block}"

    # a snapshot with a clear holds the counts before the clear
    await env.write(regs.REG_MON_CTRL, SNAPSHOT | CLEAR)
    counts = [await env.read(regs.REG_MON_COUNT0 + 4 * block) for block in range(frames.NUM_BLOCKS)]
    total = counts[0] // per_block[0]
    assert total > crossings and counts == [total * value for value in per_block], \
        f"counts {counts} after SNAPSHOT and CLEAR, per crossing {per_block}"

    # two whole crossings at least between the clear and the next snapshot
    await env.cycles(2 * frames.PHASES)
    await env.write(regs.REG_MON_CTRL, SNAPSHOT)
    counts = [await env.read(regs.REG_MON_COUNT0 + 4 * block) for block in range(frames.NUM_BLOCKS)]
    since_clear = counts[0] // per_block[0]
    assert 0 < since_clear < 8 and counts == [since_clear * value for value in per_block], \
        f"counts {counts} shortly after the clear, per crossing {per_block}"

    degraded = [item.frame.bx for item in env.monitors[OutLane.MAXIMA].since(env.cycle - 200)
                if item.frame.degraded]
    assert not degraded, f"degraded maxima frames {degraded}"

    await env.write(regs.REG_SPY_CTRL, 0)
    assert await env.read(regs.REG_SPY_STATUS) & PLAYING == 0


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
def test_spy_smoke():
    sim.run(sim.TOP, __file__)

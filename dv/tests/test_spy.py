# ============================================================================
# test_spy.py : spy capture and inject playback at the pins
# ============================================================================
from typing import List

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, selector, showers, spy
from model.config import BankConfig
from model.frames import Mode, OutLane
from tb import spy as access
from tb.cases import seed_of
from tb.env import BCR_EFFECT, RESET_RELEASE
from tb.spy import (CAPTURE, CAPTURING, PLAYBACK, PLAYING, TRIGGERED, WRAPPED, Pins, local_bx,
                    local_phase, random_capture, recorded, started)

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
SHORT_ORBIT     = 100
SHADOW_BASE     = 0x1000
BK_LANE_ENABLE  = 0x008
TOWER_LANES     = 16
LATENCIES       = (0, 3, 9, 12, 17)
SAMPLED_ROWS    = 10
TRIGGER_AHEAD   = 6
LOCK_CROSSINGS  = 40
FULL_READ_POST  = 120
MIN_UNWRITTEN   = 64
MAX_ZERO_ROWS   = 8
LIVE_PRESHOWER  = 0.4
SPY_WAITS       = 2
SYNC_LOCKED     = 2
LISTED_ERRORS   = 16


def expected_row(pins: Pins, window: spy.Window, ram: int, row: int) -> int:
    """Row contents after the capture, zero for a row not written since reset."""
    cycle = window.rows.get(row)
    if cycle is None:
        return 0
    if ram == spy.OUTPUT_RAM:
        return pins.out[cycle]
    return pins.input_row(cycle, ram)


async def check_window(env, pins: Pins, window: spy.Window, rng, errors: list,
                       full: bool = False):
    """Compare SPY_STATUS and the rows of all four RAMs with the pins.

    Sampled rows are read unless ``full`` is set, which reads all 256 rows.
    """
    status = await env.read(env.regs.REG_SPY_STATUS)
    if status != window.status():
        errors.append(f"SPY_STATUS 0x{status:08x}, model 0x{window.status():08x}")
        return

    if full:
        rows = set(range(spy.ROWS))
    else:
        rows = {window.start, window.end, int(rng.integers(0, spy.ROWS))}
        rows |= {int(row) for row in rng.choice(sorted(window.rows), SAMPLED_ROWS, replace=False)}
        if window.trigger_cycle is not None:
            rows.add([row for row, cycle in window.rows.items()
                      if cycle == window.trigger_cycle][0])

    mismatches = 0
    for row in sorted(rows):
        cycle = window.rows.get(row)
        for ram in range(spy.INPUT_RAMS + 1):
            seen = await access.read_row(env, ram, row)
            if seen == expected_row(pins, window, ram, row):
                continue
            mismatches += 1
            if mismatches > LISTED_ERRORS:
                continue
            if cycle is None:
                errors.append(f"RAM {ram} row {row}: not written since reset, "
                              f"reads 0x{seen:x}")
                continue
            near = [offset for offset in range(-3, 4)
                    if (pins.out[cycle + offset] if ram == spy.OUTPUT_RAM
                        else pins.input_row(cycle + offset, ram)) == seen]
            errors.append(f"RAM {ram} row {row}: expected cycle {cycle}, "
                          f"matches cycle offsets {near}")
    if mismatches > LISTED_ERRORS:
        errors.append(f"{mismatches} rows differ in all, the first {LISTED_ERRORS} listed")


# ----------------------------------------------------------------------------
# Capture
# ----------------------------------------------------------------------------
@cocotb.test()
async def capture_on_orbit_wrap(dut):
    """A trigger on BX 0 after the wrap of a short orbit closes a wrapped window."""
    seed = seed_of("test_spy", "capture_on_orbit_wrap")
    env, rng, pins = await random_capture(dut, seed, orbit=SHORT_ORBIT)
    regs = env.regs
    post = 177

    await env.write(regs.REG_SPY_TRIGGER_BX, 0)
    await env.write(regs.REG_SPY_POST, post)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    start = pins.last_write(regs.REG_SPY_CTRL)

    window = spy.capture(start, local_bx(env), 0, post, SHORT_ORBIT)
    await env.until(max(window.rows.values()) + 20)
    assert local_phase(env)(window.trigger_cycle) == 0
    assert local_bx(env)(window.trigger_cycle - 1) == SHORT_ORBIT - 1

    assert await env.read(regs.REG_SPY_CTRL) == 0
    errors = []
    await check_window(env, pins, window, rng, errors)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def capture_read_in_full(dut):
    """A triggered window under shower traffic, shorter than the RAMs, read back in full."""
    seed = seed_of("test_spy", "capture_read_in_full")
    env, rng, pins = await recorded(dut, seed)
    regs = env.regs
    orbit = env.timeline.orbit

    # live ECAL lanes, so that the output lanes carry maxima and halo words
    await start_live(env, rng, {}, preshower=LIVE_PRESHOWER)
    await env.cycles(LOCK_CROSSINGS * frames.PHASES)

    crossing, _ = env.timeline.locate(env.cycle)
    trigger_bx = env.timeline.bx(crossing + TRIGGER_AHEAD)
    await env.write(regs.REG_SPY_TRIGGER_BX, trigger_bx)
    await env.write(regs.REG_SPY_POST, FULL_READ_POST)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    start = pins.last_write(regs.REG_SPY_CTRL)

    window = spy.capture(start, local_bx(env), trigger_bx, FULL_READ_POST, orbit)
    await env.until(max(window.rows.values()) + 20)
    unwritten = spy.ROWS - len(window.rows)
    assert window.triggered and not window.wrapped, f"model status 0x{window.status():08x}"
    assert unwritten >= MIN_UNWRITTEN, f"only {unwritten} rows left unwritten"

    # Captured rows must be nearly all nonzero, because a written row that holds zero
    # cannot be told from an unwritten one.
    for ram in range(spy.INPUT_RAMS + 1):
        zero = [row for row in window.rows if not expected_row(pins, window, ram, row)]
        assert len(zero) <= MAX_ZERO_ROWS, \
            f"RAM {ram}: {len(zero)} of {len(window.rows)} captured rows are zero"

    errors = []
    await check_window(env, pins, window, rng, errors, full=True)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def capture_without_trigger(dut):
    """A trigger BX past the orbit runs a ring until CAPTURE is cleared."""
    seed = seed_of("test_spy", "capture_without_trigger")
    env, rng, pins = await random_capture(dut, seed)
    regs = env.regs
    staged = 0x5A5A1234

    await env.write(regs.REG_SPY_DATA0, staged)
    await env.write(regs.REG_SPY_TRIGGER_BX, env.timeline.orbit)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    start = pins.last_write(regs.REG_SPY_CTRL)
    await env.cycles(2 * spy.ROWS + 37)

    # refused and harmless accesses while capturing
    status = await env.read(regs.REG_SPY_STATUS)
    assert status & (CAPTURING | TRIGGERED | WRAPPED) == CAPTURING | WRAPPED, f"0x{status:08x}"
    await env.write(regs.REG_SPY_ADDR, 0x105, error=True)
    await env.write(regs.REG_SPY_DATA0 + 28, 1, error=True)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK, error=True)
    await env.write(regs.REG_SPY_CTRL, CAPTURE | PLAYBACK, error=True)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.write(regs.REG_SPY_STATUS, 0, error=True)
    assert await env.read(regs.REG_SPY_DATA0) == staged
    assert await env.read(regs.REG_SPY_ADDR) == 0

    await env.write(regs.REG_SPY_CTRL, 0)
    stop = pins.last_write(regs.REG_SPY_CTRL)
    window = spy.capture(start, local_bx(env), env.timeline.orbit, 0, env.timeline.orbit,
                         stop_write=stop)
    errors = []
    await check_window(env, pins, window, rng, errors, full=True)
    waits = {key: set(values) for key, values in pins.waits.items()
             if regs.REG_SPY_CTRL <= key[0] < regs.REG_MON_COUNT0 + 32}
    expected = {key: {1 if key == (regs.REG_SPY_STATUS, True) else SPY_WAITS} for key in waits}
    if waits != expected or len(waits) < 9:
        errors.append(f"wait states by address and write {waits}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def capture_rearmed(dut):
    """SPY_TRIGGER_BX and SPY_POST written during a capture, before and after the trigger."""
    seed = seed_of("test_spy", "capture_rearmed")
    env, rng, pins = await random_capture(dut, seed)
    regs = env.regs
    orbit = env.timeline.orbit
    writes = []

    async def write(address, name, value):
        await env.write(address, value)
        writes.append((pins.last_write(address), name, value))

    await env.write(regs.REG_SPY_TRIGGER_BX, orbit)
    await env.write(regs.REG_SPY_POST, 50)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    start = pins.last_write(regs.REG_SPY_CTRL)
    await env.cycles(300)

    await write(regs.REG_SPY_POST, "post", 30)
    crossing, _ = env.timeline.locate(env.cycle)
    await write(regs.REG_SPY_TRIGGER_BX, "trigger", env.timeline.bx(crossing + 3))
    window = spy.capture(start, local_bx(env), orbit, 50, orbit, writes=writes)
    await env.until(window.trigger_cycle + 2)
    await write(regs.REG_SPY_POST, "post", 200)
    window = spy.capture(start, local_bx(env), orbit, 50, orbit, writes=writes)
    assert writes[-1][0] > window.trigger_cycle
    await env.until(max(window.rows.values()) + 20)

    errors = []
    await check_window(env, pins, window, rng, errors)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def stop_meets_last_cycle(dut):
    """A stop write in the last captured cycle keeps TRIGGERED, one a cycle earlier does not."""
    seed = seed_of("test_spy", "stop_meets_last_cycle")
    env, rng, pins = await random_capture(dut, seed, keep=False)
    regs = env.regs
    post = 40

    # cycles from the call of a write to the cycle in which it completes
    called = env.cycle
    await env.write(regs.REG_SPY_POST, post)
    lead = pins.last_write(regs.REG_SPY_POST) - called

    for early, triggered in ((0, TRIGGERED), (1, 0)):
        crossing, _ = env.timeline.locate(env.cycle)
        trigger_bx = env.timeline.bx(crossing + 4)
        await env.write(regs.REG_SPY_TRIGGER_BX, trigger_bx)
        await env.write(regs.REG_SPY_CTRL, CAPTURE)
        start = pins.last_write(regs.REG_SPY_CTRL)
        last = env.timeline.start(crossing + 4) + post

        await env.until(last - early - lead)
        await env.write(regs.REG_SPY_CTRL, 0)
        stop = pins.last_write(regs.REG_SPY_CTRL)
        assert stop == last - early, f"stop write in cycle {stop}, not {last - early}"
        status = await env.read(regs.REG_SPY_STATUS)
        end = (stop - start - 1) % spy.ROWS
        expected = triggered | end << 16
        assert status == expected, \
            f"stop {early} cycles before the last: 0x{status:08x}, expected 0x{expected:08x}"


# ----------------------------------------------------------------------------
# Playback
# ----------------------------------------------------------------------------
def pattern_lanes(rng, lanes):
    """25 shower images, each lane's frames with a stale BX ID and a bad CRC."""
    images = [showers.shower_image(rng, showers=int(rng.integers(2, 8)))
              for _ in range(spy.PLAY_ROWS // frames.FRAME_WORDS)]
    words = {lane: [] for lane in lanes}
    for image in images:
        payloads = showers.crossing_payloads(image)
        for lane in lanes:
            frame = frames.Frame(bx=0x7A5, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                                 payload=payloads[lane])
            stored = frame.words()
            stored[-1] ^= 0x1
            words[lane] += stored
    return images, words


def live_source(rng, images, preshower: float = 0.0):
    """Serializer frames of the live lanes, from a random image per crossing.

    ``preshower`` is the occupancy of the preshower and bi-pad bits, none when 0.
    """
    payloads = {}

    def source(lane, crossing, bx):
        if crossing not in images:
            images[crossing] = showers.shower_image(rng, showers=int(rng.integers(2, 8)))
            bits = (showers.preshower_bits(rng, images[crossing], occupancy=preshower)
                    if preshower else (None, None))
            payloads[crossing] = showers.crossing_payloads(images[crossing], *bits)
        payload = payloads[crossing][lane]
        return frames.Frame(bx=bx, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                            payload=payload)
    return source


def latency(lane: int) -> int:
    return LATENCIES[lane % len(LATENCIES)]


async def start_ecal(env, lane_enable: int):
    for lane in range(frames.NUM_LANES):
        await env.set_lane_latency(lane, latency(lane))
    await env.write(SHADOW_BASE + BK_LANE_ENABLE, lane_enable)
    crossing, _ = env.timeline.locate(env.cycle)
    await env.write(env.regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
    await env.write(env.regs.REG_CONTROL, 1)


async def start_live(env, rng, images, preshower: float = 0.0):
    """Shower frames on every ECAL lane, with the tower lanes enabled by a commit."""
    env.serializer.setup_mode(Mode.ECAL, [latency(lane) for lane in range(frames.NUM_LANES)])
    env.serializer.set_source(live_source(rng, images, preshower))
    crossing, _ = env.timeline.locate(env.cycle)
    env.serializer.start(crossing + 1)
    await start_ecal(env, (1 << TOWER_LANES) - 1)


def compare_maxima(env, expected_lanes, since: int, bank: BankConfig, errors: list) -> int:
    """Compare maxima and unerased frames from ``since`` on. Returns the count compared."""
    compared = 0
    results = {}
    for lane in (OutLane.MAXIMA, OutLane.CANDIDATES):
        for item in env.monitors[lane].frames:
            if item.cycle < since or item.frame.degraded:
                continue
            lanes = expected_lanes(item.frame.bx)
            if lanes is None:
                continue
            key = tuple(tuple(words) for words in lanes)
            if key not in results:
                results[key] = cluster.crossing_result(lanes, bank)
            result = results[key]
            words = result.max_words if lane == OutLane.MAXIMA else result.unerased_words
            compared += 1
            if list(item.payload) != list(words) and len(errors) < 8:
                errors.append(f"{lane.name} BX {item.frame.bx} at {item.cycle}: "
                              f"{[hex(w) for w in item.payload]} != {[hex(w) for w in words]}")
    return compared


@cocotb.test()
async def inject_showers(dut):
    """Injected shower frames give the model's maxima with and without live lanes."""
    seed = seed_of("test_spy", "inject_showers")
    env, rng, pins = await recorded(dut, seed, keep=False)
    regs = env.regs
    tower_lanes = list(range(TOWER_LANES))
    images, stored = pattern_lanes(rng, tower_lanes)
    live_images = {}
    bank = BankConfig(chip_mode=Mode.ECAL, lane_enable=(1 << TOWER_LANES) - 1)
    bx_of, phase_of = local_bx(env), local_phase(env)
    orbit = env.timeline.orbit

    await access.store_pattern(env, stored, spy.PLAY_ROWS)
    await start_live(env, rng, live_images)

    # every tower lane injected
    await env.write(regs.REG_SPY_INJECT, (1 << TOWER_LANES) - 1)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    first = spy.first_play_cycle(pins.last_write(regs.REG_SPY_CTRL), phase_of)
    payloads = [showers.crossing_payloads(image) for image in images]
    pattern = {lane: {} for lane in tower_lanes}

    def map_pattern(since: int, loops: int):
        """BX ID of every pattern frame whose header is played from ``since`` on."""
        for lane in tower_lanes:
            pattern[lane].clear()
            for loop in range(loops):
                for index in range(len(images)):
                    if first + loop * spy.PLAY_ROWS + index * frames.FRAME_WORDS < since:
                        continue
                    bx = spy.pattern_bx(first, index, bx_of, phase_of, latency(lane), orbit, loop)
                    pattern[lane][bx] = payloads[index][lane]

    map_pattern(first, 3)

    def injected(bx, lanes):
        if any(bx not in pattern[lane] for lane in lanes):
            return None
        return [pattern[lane][bx] for lane in lanes]

    def injected_only(bx):
        lanes = injected(bx, tower_lanes)
        return None if lanes is None else lanes + [[0] * 8] * 8

    settle = first + 12 * frames.PHASES
    await env.until(first + 45 * frames.PHASES)
    for lane in tower_lanes:
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked on the pattern: 0x{status:08x}"
        for counter in (regs.LANE_CNT_CRC, regs.LANE_CNT_BX):
            await env.write(env.lane_address(lane, counter), 0)
    await env.cycles(10 * frames.PHASES)
    for lane in tower_lanes:
        for counter in (regs.LANE_CNT_CRC, regs.LANE_CNT_BX):
            value = await env.read(env.lane_address(lane, counter))
            assert value == 0, f"lane {lane}: {value} errors at 0x{counter:03x} while playing"
    errors = []
    compared = compare_maxima(env, injected_only, settle, bank, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 40, f"{compared} frames compared"
    for monitor in env.monitors:
        monitor.clear()

    # a BCR that restarts the timeline in phase 5
    crossing, _ = env.timeline.locate(env.cycle)
    await env.until(env.timeline.start(crossing + 1) + 4 - BCR_EFFECT)
    moved = await env.bcr()
    map_pattern(moved, 12)
    await env.until(moved + 50 * frames.PHASES)
    for lane in tower_lanes:
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked after the BCR: 0x{status:08x}"
    compared = compare_maxima(env, injected_only, moved + 36 * frames.PHASES, bank, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 20, f"{compared} frames compared after the BCR"
    for monitor in env.monitors:
        monitor.clear()

    # half of the lanes injected, the others live
    half = TOWER_LANES // 2
    await env.write(regs.REG_SPY_INJECT, (1 << half) - 1)
    changed = env.cycle

    def mixed(bx):
        lanes = injected(bx, range(half))
        crossings = [k for k in live_images if env.timeline.bx(k) == bx]
        if lanes is None or not crossings:
            return None
        live = showers.crossing_payloads(live_images[crossings[-1]])
        return lanes + live[half:TOWER_LANES] + [[0] * 8] * 8

    await env.until(changed + 40 * frames.PHASES)
    for lane in tower_lanes:
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked after the mask change: 0x{status:08x}"
    compared = compare_maxima(env, mixed, changed + 12 * frames.PHASES, bank, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 30, f"{compared} frames compared"

    status = await env.read(regs.REG_SPY_STATUS)
    assert status & PLAYING, f"SPY_STATUS 0x{status:08x}"
    await env.write(regs.REG_SPY_ADDR, 0, error=True)
    await env.write(regs.REG_SPY_CTRL, CAPTURE, error=True)
    # every lane back on its PHY input
    for monitor in env.monitors:
        monitor.clear()
    await env.write(regs.REG_SPY_CTRL, 0)
    stopped = env.cycle
    assert await env.read(regs.REG_SPY_STATUS) & PLAYING == 0

    def live_only(bx):
        crossings = [k for k in live_images if env.timeline.bx(k) == bx]
        if not crossings:
            return None
        return showers.crossing_payloads(live_images[crossings[-1]])[:TOWER_LANES] + [[0] * 8] * 8

    await env.until(stopped + 40 * frames.PHASES)
    for lane in tower_lanes:
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & 3 == SYNC_LOCKED, f"lane {lane} not locked after playback: 0x{status:08x}"
    compared = compare_maxima(env, live_only, stopped + 25 * frames.PHASES, bank, errors)
    assert not errors, "\n".join(errors)
    assert compared >= 20, f"{compared} frames compared"


SELECTOR_SOURCES = 8
HCAL_SOURCES     = 0xC0
BK_MODE          = 0x000
BK_SOURCE_KIND   = 0x014
BK_SEL_SLOT0     = 0x020
SLOTS            = [selector.Slot(30, selector.PHOTON, 4), selector.Slot(10, selector.ELECTRON, 3),
                    selector.Slot(60, selector.HADRON, 4)]


def source_maxima(rng, count: int) -> List[List[int]]:
    """Maxima words of ``count`` ECAL crossings with showers, preshower and a random PID LUT."""
    lut = [int(value) for value in rng.integers(0, 4, size=256)]
    bank = BankConfig(chip_mode=Mode.ECAL, lane_enable=(1 << frames.NUM_LANES) - 1, pid_lut=lut)
    maxima = []
    for _ in range(count):
        towers = showers.shower_image(rng, showers=int(rng.integers(4, 12)))
        preshower, bipad = showers.preshower_bits(rng, towers, occupancy=0.4)
        lanes = showers.crossing_payloads(towers, preshower, bipad)
        maxima.append(cluster.crossing_result(lanes, bank).max_words)
    return maxima


@cocotb.test()
async def inject_selector(dut):
    """Maxima of ECAL showers played into selector lanes give the model's candidates."""
    seed = seed_of("test_spy", "inject_selector")
    env, rng, pins = await recorded(dut, seed, keep=False)
    regs = env.regs
    source_lanes = list(range(SELECTOR_SOURCES))
    crossings = spy.PLAY_ROWS // frames.FRAME_WORDS
    pool = source_maxima(rng, 12)
    sources = [[pool[int(rng.integers(0, len(pool)))] for _ in source_lanes]
               for _ in range(crossings)]
    stored = {lane: [] for lane in source_lanes}
    for crossing in range(crossings):
        for lane in source_lanes:
            frame = frames.Frame(bx=0, lane_id=lane, ftype=frames.input_type(Mode.SELECTOR, lane),
                                 payload=sources[crossing][lane])
            stored[lane] += frame.words()
    bank = BankConfig(chip_mode=Mode.SELECTOR, lane_enable=(1 << SELECTOR_SOURCES) - 1,
                      source_kind=HCAL_SOURCES,
                      sel_slots=[(slot.min_et, slot.ptype, slot.count) for slot in SLOTS])
    bx_of, phase_of = local_bx(env), local_phase(env)

    await access.store_pattern(env, stored, spy.PLAY_ROWS)
    await env.write(SHADOW_BASE + BK_MODE, int(Mode.SELECTOR))
    await env.write(SHADOW_BASE + BK_SOURCE_KIND, HCAL_SOURCES)
    for index, slot in enumerate(SLOTS):
        await env.write(SHADOW_BASE + BK_SEL_SLOT0 + 4 * index, slot.pack())
    await start_ecal(env, bank.lane_enable)
    await env.write(regs.REG_SPY_INJECT, bank.lane_enable)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    first = spy.first_play_cycle(pins.last_write(regs.REG_SPY_CTRL), phase_of)

    pattern = {lane: {} for lane in source_lanes}
    for lane in source_lanes:
        for loop in range(4):
            for index in range(crossings):
                bx = spy.pattern_bx(first, index, bx_of, phase_of, latency(lane),
                                    env.timeline.orbit, loop)
                pattern[lane][bx] = sources[index][lane]

    await env.until(first + 60 * frames.PHASES)
    errors = []
    compared = 0
    selected = 0
    for lane, field in ((OutLane.CANDIDATES, "cand_words"), (OutLane.MAXIMA, "max_words")):
        for item in env.monitors[lane].frames:
            bx = item.frame.bx
            if item.cycle < first + 12 * frames.PHASES or item.frame.degraded:
                continue
            if any(bx not in pattern[source] for source in source_lanes):
                continue
            lanes = [pattern[source][bx] for source in source_lanes] + [[0] * 8] * 16
            words = getattr(selector.crossing_result(lanes, bank, bx), field)
            compared += 1
            selected += sum(1 for word in words if word)
            if list(item.payload) != list(words) and len(errors) < 8:
                errors.append(f"{lane.name} BX {bx} at {item.cycle}: "
                              f"{[hex(w) for w in item.payload]} != {[hex(w) for w in words]}")
    assert not errors, "\n".join(errors)
    assert compared >= 60, f"{compared} frames compared"
    assert selected >= compared, f"only {selected} candidates in {compared} frames"


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
async def reset_with_access(env, address: int):
    """Reset with a read already waiting as rst_n rises. Returns the data and the ready cycle."""
    dut = env.dut
    dut.rst_n.value = 0
    for monitor in env.monitors:
        monitor.reset()
    await env.cycles(4)
    dut.rst_n.value = 1
    released = env.cycle
    ready = []

    def sample(cycle):
        if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
            ready.append(cycle)

    env.add_sampler(sample)
    data, error = await env.access(address)
    assert not error, f"read of 0x{address:03x} refused after reset"
    env.reset_release = released + 1 + RESET_RELEASE
    return data, ready[0] - env.reset_release


@cocotb.test()
async def reset_in_capture_and_playback(dut):
    """Reset stops a capture or a playback, zeroes every spy row and clears the monitor."""
    seed = seed_of("test_spy", "reset_in_capture_and_playback")
    env = await started(dut, seed)
    regs = env.regs
    rng = np.random.default_rng(seed)
    cocotb.start_soon(access.drive_random(env, rng))

    await env.write(regs.REG_SPY_TRIGGER_BX, env.timeline.orbit)
    await env.write(regs.REG_SPY_CTRL, CAPTURE)
    await env.cycles(60)
    status, ready = await reset_with_access(env, regs.REG_SPY_STATUS)
    assert status == 0, f"SPY_STATUS 0x{status:08x} in the first access after reset"
    assert 0 <= ready <= SPY_WAITS, f"first access ready {ready} cycles after leaving reset"
    assert await env.read(regs.REG_SPY_CTRL) == 0
    assert await env.read(regs.REG_SPY_TRIGGER_BX) == 0
    for ram in range(spy.INPUT_RAMS + 1):
        for row in (0, 17, 59):
            assert await access.read_row(env, ram, row) == 0, f"RAM {ram} row {row} after reset"

    await env.bcr()
    await access.write_row(env, 0, 0, int(rng.integers(1, 1 << 62)))
    await env.write(regs.REG_SPY_INJECT, 0xFF)
    await env.write(regs.REG_SPY_CTRL, PLAYBACK)
    await env.cycles(400)

    # threshold 0 counts every tower of the empty crossings
    towers = frames.BLOCK_DIM ** 2
    pins = Pins(keep=False).attach(env)
    await env.write(regs.REG_MON_CTRL, access.SNAPSHOT)
    before = await access.read_counts(env)
    assert before == [before[0]] * frames.NUM_BLOCKS and before[0] % towers == 0, \
        f"counts {before} before reset"

    await env.reset()
    await env.write(regs.REG_SPY_ADDR, 0)
    for word in range(access.ROW_WORDS):
        assert await env.read(regs.REG_SPY_DATA0 + 4 * word) == 0, f"word {word} after reset"
    assert await env.read(regs.REG_SPY_STATUS) == 0
    assert await env.read(regs.REG_SPY_INJECT) == 0
    assert await access.read_counts(env) == [0] * frames.NUM_BLOCKS

    # the timer runs from reset, so only crossings started since then may be counted
    await env.write(regs.REG_MON_CTRL, access.SNAPSHOT)
    after = await access.read_counts(env)
    started_since = (pins.last_write(regs.REG_MON_CTRL) - env.reset_release) // frames.PHASES + 1
    assert before[0] > started_since * towers, f"{before} too few to tell a kept count"
    assert after == [after[0]] * frames.NUM_BLOCKS and after[0] <= started_since * towers, \
        f"counts {after} after reset, at most {started_since} crossings since reset"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "capture_read_in_full",
    "capture_on_orbit_wrap",
    "capture_without_trigger",
    "capture_rearmed",
    "stop_meets_last_cycle",
    "inject_showers",
    "inject_selector",
    "reset_in_capture_and_playback",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_spy(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

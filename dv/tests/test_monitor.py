# ============================================================================
# test_monitor.py : occupancy monitor counts at the pins
# ============================================================================
import itertools

import cocotb
import numpy as np
import pytest

import sim
from model import frames, showers, spy
from model.frames import Mode, OutLane
from tb import spy as access
from tb.cases import seed_of
from tb.env import Env, MAIN_TO_HEADER
from tb.serializer import Fault
from tb.spy import CLEAR, SNAPSHOT, Pins

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
SHADOW_BASE     = 0x1000
BK_LANE_ENABLE  = 0x008
TOWER_LANES     = 16
LATENCY         = 4
THRESHOLD_DELAY = 11
SPACING         = 6 * frames.PHASES + 1


async def started(dut, seed: int, rng, images: dict, faults=(), zeroed=None) -> Env:
    """ECAL traffic on the tower lanes, with a CRC fault per (lane, crossing offset).

    ``zeroed`` collects the lanes that each fault zeroes, by crossing.
    """
    env = await access.started(dut, seed)

    def source(lane, crossing, bx):
        if crossing not in images:
            images[crossing] = showers.shower_image(rng, showers=int(rng.integers(2, 10)))
        payload = showers.crossing_payloads(images[crossing])[lane]
        return frames.Frame(bx=bx, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                            payload=payload)

    env.serializer.setup_mode(Mode.ECAL, LATENCY)
    for lane in range(TOWER_LANES, frames.NUM_LANES):
        env.serializer.setup(lane, active=False)
    env.serializer.set_source(source)
    crossing, _ = env.timeline.locate(env.cycle)
    for lane, offset in faults:
        env.serializer.inject(lane, crossing + offset, Fault.crc())
        if zeroed is not None:
            zeroed.setdefault(crossing + offset, set()).add(lane)
    env.serializer.start(crossing + 1)

    for lane in range(TOWER_LANES):
        await env.set_lane_latency(lane, LATENCY)
    await env.write(SHADOW_BASE + BK_LANE_ENABLE, (1 << TOWER_LANES) - 1)
    crossing, _ = env.timeline.locate(env.cycle)
    await env.write(env.regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
    await env.write(env.regs.REG_CONTROL, 1)
    await env.cycles(12 * frames.PHASES)
    return env


# ----------------------------------------------------------------------------
# Expected counts
# ----------------------------------------------------------------------------
def released_image(images, crossing, zeroed):
    """Towers of a crossing as released, with the columns of failed lanes zeroed."""
    towers = np.array(images[crossing])
    for lane in zeroed.get(crossing, ()):
        towers[:spy.OWN_ROWS, lane] = 0
    return towers


def crossings_seen(env, images, threshold_at, zeroed=None):
    """(header cycle, hits as released) of every maxima frame, by header cycle.

    A degraded frame that no fault in ``zeroed`` explains, such as one sent
    before the lanes locked, has hits None and explains no count.
    """
    zeroed = zeroed or {}
    by_bx = {env.timeline.bx(crossing): crossing for crossing in images}
    seen = []
    for item in env.monitors[OutLane.MAXIMA].frames:
        crossing = by_bx.get(item.frame.bx)
        if crossing is None:
            continue
        if item.frame.degraded and crossing not in zeroed:
            seen.append((item.cycle, None))
            continue
        hits = spy.block_hits(released_image(images, crossing, zeroed), threshold_at(item.cycle))
        seen.append((item.cycle, hits))
    return sorted(seen, key=lambda entry: entry[0])


def explain(seen, clear_cycle, snapshot_cycle, counts):
    """Every crossing range (first, last) whose sum gives ``counts``.

    A crossing is added between its release check and its maxima header, so
    one whose header is within MAIN_TO_HEADER cycles of a write can fall on
    either side of it.
    """
    firsts = [index for index, (header, _) in enumerate(seen)
              if clear_cycle < header <= clear_cycle + MAIN_TO_HEADER + frames.PHASES]
    lasts = [index for index, (header, _) in enumerate(seen)
             if snapshot_cycle - frames.PHASES < header <= snapshot_cycle + MAIN_TO_HEADER]
    found = []
    for first, last in itertools.product(firsts, lasts):
        if any(hits is None for _, hits in seen[first:last + 1]):
            continue
        monitor = spy.Monitor()
        monitor.control(snapshot=False, clear=True)
        for _, hits in seen[first:last + 1]:
            monitor.add(hits)
        monitor.control(snapshot=True, clear=False)
        if monitor.snapshot_counts == counts:
            found.append((first, last))
    return found


async def measure(env, pins, plan):
    """Write MON_CTRL per ``plan`` entry (bits, gap) and read the counts after each snapshot.

    Each write starts ``gap`` cycles after the start of the one before.
    """
    regs = env.regs
    results = []
    target = env.cycle
    for bits, gap in plan:
        target += gap
        if env.cycle >= target:
            raise RuntimeError(f"MON_CTRL write due in cycle {target} is late")
        await env.until(target)
        await env.write(regs.REG_MON_CTRL, bits)
        cycle = pins.last_write(regs.REG_MON_CTRL)
        counts = await access.read_counts(env) if bits & SNAPSHOT else None
        results.append((bits, cycle, counts))
    return results


def check(seen, results, errors):
    """Each snapshot holds whole crossings since the last clear, each counted once."""
    clear_cycle = None
    previous_last = None
    checked = 0
    for bits, cycle, counts in results:
        if bits & SNAPSHOT and clear_cycle is not None:
            checked += 1
            found = explain(seen, clear_cycle, cycle, counts)
            if previous_last is not None:
                found = [pair for pair in found if pair[0] in (previous_last + 1, previous_last + 2)]
            if not found:
                near = [(header, hits) for header, hits in seen
                        if clear_cycle - 40 < header < cycle + 60]
                errors.append(f"snapshot at {cycle} after clear at {clear_cycle}: {counts} {near}")
                previous_last = None
            else:
                previous_last = found[0][1] if bits & CLEAR else None
        if bits & CLEAR:
            clear_cycle = cycle
            if not bits & SNAPSHOT:
                previous_last = None
    return checked


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def counts_over_random_crossings(dut):
    """Snapshots taken while counting, with and without a clear, at two thresholds."""
    seed = seed_of("test_monitor", "counts_over_random_crossings")
    rng = np.random.default_rng(seed)
    images = {}
    zeroed = {}
    env = await started(dut, seed, rng, images, faults=[(3, 30), (9, 47)], zeroed=zeroed)
    regs = env.regs
    pins = Pins(keep=False).attach(env)
    threshold = int(rng.integers(10, 60))
    blocks = []

    # a threshold is written 11 cycles ahead of the clear that starts its measurement
    await env.write(regs.REG_MON_THRESHOLD, threshold)
    await env.cycles(THRESHOLD_DELAY)
    plan = [(CLEAR, 1)] + [(SNAPSHOT | (CLEAR if step % 3 == 0 else 0), SPACING + step % 4)
                           for step in range(12)]
    blocks.append((threshold, await measure(env, pins, plan)))

    await env.write(regs.REG_MON_THRESHOLD, 0)
    await env.cycles(THRESHOLD_DELAY)
    plan = [(CLEAR, 1), (SNAPSHOT, 2 * SPACING), (SNAPSHOT | CLEAR, SPACING)]
    blocks.append((0, await measure(env, pins, plan)))
    await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)

    errors = []
    checked = 0
    for level, results in blocks:
        seen = crossings_seen(env, images, lambda header: level, zeroed)
        checked += check(seen, results, errors)
    assert not errors, "\n".join(errors)
    assert checked >= 14, f"{checked} snapshots checked"
    degraded = sum(1 for item in env.monitors[OutLane.MAXIMA].frames if item.frame.degraded)
    assert degraded >= 2, f"{degraded} degraded crossings, the CRC faults were not seen"


@cocotb.test()
async def clear_meets_a_count(dut):
    """SNAPSHOT with CLEAR swept over ten phases never counts a crossing twice."""
    seed = seed_of("test_monitor", "clear_meets_a_count")
    rng = np.random.default_rng(seed)
    images = {}
    env = await started(dut, seed, rng, images)
    regs = env.regs
    pins = Pins(keep=False).attach(env)
    threshold = 25

    await env.write(regs.REG_MON_THRESHOLD, threshold)
    await env.cycles(THRESHOLD_DELAY)
    plan = [(CLEAR, 1)] + [(SNAPSHOT | CLEAR, SPACING) for _ in range(2 * frames.PHASES)]
    results = await measure(env, pins, plan)
    await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)

    phases = {env.timeline.locate(cycle)[1] for _, cycle, _ in results}
    assert len(phases) == frames.PHASES, f"writes at phases {sorted(phases)}"
    seen = crossings_seen(env, images, lambda header: threshold)
    errors = []
    checked = check(seen, results, errors)
    assert not errors, "\n".join(errors)
    assert checked == 2 * frames.PHASES


@cocotb.test()
async def threshold_change_while_counting(dut):
    """A threshold written during a measurement applies to whole crossings from some crossing on."""
    seed = seed_of("test_monitor", "threshold_change_while_counting")
    rng = np.random.default_rng(seed)
    images = {}
    env = await started(dut, seed, rng, images)
    regs = env.regs
    pins = Pins(keep=False).attach(env)
    before, after = 12, 40

    await env.write(regs.REG_MON_THRESHOLD, before)
    await env.cycles(THRESHOLD_DELAY)
    results = await measure(env, pins, [(CLEAR, 1)])
    clear_cycle = results[0][1]
    await env.cycles(3 * frames.PHASES + 4)
    await env.write(regs.REG_MON_THRESHOLD, after)
    changed = pins.last_write(regs.REG_MON_THRESHOLD)
    results = await measure(env, pins, [(SNAPSHOT, 4 * frames.PHASES + 7)])
    snapshot_cycle, counts = results[0][1], results[0][2]
    await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)

    old = crossings_seen(env, images, lambda header: before)
    new = crossings_seen(env, images, lambda header: after)
    assert [header for header, _ in old] == [header for header, _ in new]

    # every crossing added before the change plus 11 cycles may use either value
    found = []
    for first, last in itertools.product(range(len(old)), repeat=2):
        if not (clear_cycle < old[first][0] <= clear_cycle + MAIN_TO_HEADER + frames.PHASES):
            continue
        if not (snapshot_cycle - frames.PHASES < old[last][0] <= snapshot_cycle + MAIN_TO_HEADER):
            continue
        if any(hits is None for _, hits in old[first:last + 1]):
            continue
        for switch in range(first, last + 2):
            # crossing ``switch`` is the first one counted with the new value
            if switch <= last and old[switch][0] - 1 <= changed:
                continue
            if switch > first and old[switch - 1][0] - MAIN_TO_HEADER >= changed + THRESHOLD_DELAY:
                continue
            monitor = spy.Monitor()
            for index in range(first, last + 1):
                hits = (old if index < switch else new)[index][1]
                monitor.add(hits)
            monitor.control(snapshot=True, clear=False)
            if monitor.snapshot_counts == counts:
                found.append((first, switch, last))
    near = [(header, hits, new[index][1]) for index, (header, hits) in enumerate(old)
            if clear_cycle - 20 < header < snapshot_cycle + 40]
    assert found, f"counts {counts} not explained by one threshold per crossing, " \
        f"clear {clear_cycle}, change {changed}, snapshot {snapshot_cycle}: {near}"


def mode_hits(env):
    """(header cycle, hits) of every maxima lane frame at threshold 0, by its type."""
    seen = []
    for item in env.monitors[OutLane.MAXIMA].frames:
        if item.frame.ftype == frames.FrameType.MAXIMA:
            hits = [frames.BLOCK_DIM ** 2] * frames.NUM_BLOCKS
        else:
            hits = [0] * frames.NUM_BLOCKS
        seen.append((item.cycle, hits))
    return seen


@cocotb.test()
async def counted_modes(dut):
    """ECAL and HCAL crossings are counted at threshold 0, selector crossings are not."""
    env = await access.started(dut, seed_of("test_monitor", "counted_modes"))
    regs = env.regs
    pins = Pins(keep=False).attach(env)
    await env.write(regs.REG_MON_THRESHOLD, 0)

    errors = []
    for epoch, mode in enumerate((Mode.SELECTOR, Mode.HCAL, Mode.ECAL), start=1):
        await env.write(SHADOW_BASE, int(mode))
        crossing, _ = env.timeline.locate(env.cycle)
        await env.write(regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
        await env.write(regs.REG_CONTROL, 1)
        await env.until(env.timeline.start(crossing + 3 + 6) + MAIN_TO_HEADER)
        status = await env.read(regs.REG_STATUS)
        assert (status >> 4) & 0xF == epoch, f"epoch {(status >> 4) & 0xF}, not {epoch}"

        results = await measure(env, pins, [(CLEAR, 1), (SNAPSHOT, 3 * SPACING)])
        await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)
        check(mode_hits(env), results, errors)
        if mode == Mode.SELECTOR and results[-1][2] != [0] * frames.NUM_BLOCKS:
            errors.append(f"selector mode counted {results[-1][2]}")
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "counts_over_random_crossings",
    "clear_meets_a_count",
    "threshold_change_while_counting",
    "counted_modes",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_monitor(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_monitor.py : occupancy monitor counts at the pins
# ============================================================================
import bisect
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
STROBE_GAP      = 6 * frames.PHASES + 3
STROBE_PERIOD   = 12 * frames.PHASES + 1
STROBE_SWEEP    = 2 * frames.PHASES
LAG_SPAN        = range(-2 * frames.PHASES, MAIN_TO_HEADER + 3 * frames.PHASES)
ADD_TO_HEADER   = MAIN_TO_HEADER - spy.MON_ADD_AFTER_CHECK
MEETING_LAG     = ADD_TO_HEADER + spy.MON_CTRL_ACTS_AFTER


async def started(dut, seed: int, rng, images: dict, faults=(), zeroed=None) -> Env:
    """ECAL traffic on the tower lanes, with a CRC fault per (lane, crossing offset).

    ``zeroed`` collects the lanes that each fault zeroes, by crossing.
    """
    env = await access.started(dut, seed, after_window=True)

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


def measured_range(seen, clear_cycle, snapshot_cycle):
    """Indices (first, last) of the crossings counted between a clear and a snapshot.

    A strobe written MEETING_LAG cycles before a header acts in the add cycle
    of that crossing, which then belongs to neither side.
    """
    headers = [header for header, _ in seen]
    first = bisect.bisect_right(headers, clear_cycle + MEETING_LAG)
    last = bisect.bisect_left(headers, snapshot_cycle + MEETING_LAG) - 1
    return first, last


def explain(seen, clear_cycle, snapshot_cycle, counts) -> list:
    """The crossing range (first, last) of the measurement, listed if its sum gives ``counts``."""
    first, last = measured_range(seen, clear_cycle, snapshot_cycle)
    if any(hits is None for _, hits in seen[first:last + 1]):
        return []
    monitor = spy.Monitor()
    for _, hits in seen[first:last + 1]:
        monitor.add(hits)
    monitor.control(snapshot=True, clear=False)
    return [(first, last)] if monitor.snapshot_counts == counts else []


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
    """Each snapshot holds exactly the crossings added since the last clear."""
    clear_cycle = None
    checked = 0
    for bits, cycle, counts in results:
        if bits & SNAPSHOT and clear_cycle is not None:
            checked += 1
            if not explain(seen, clear_cycle, cycle, counts):
                near = [(header, hits) for header, hits in seen
                        if clear_cycle - 40 < header < cycle + 60]
                errors.append(f"snapshot at {cycle} after clear at {clear_cycle}: {counts} {near}")
        if bits & CLEAR:
            clear_cycle = cycle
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

    # a crossing added 1 to 10 cycles after the change may use either value
    first, last = measured_range(old, clear_cycle, snapshot_cycle)
    found = []
    if not any(hits is None for _, hits in old[first:last + 1]):
        for switch in range(first, last + 2):
            # crossing ``switch`` is the first one counted with the new value
            if switch <= last and old[switch][0] - ADD_TO_HEADER <= changed:
                continue
            if switch > first and old[switch - 1][0] - ADD_TO_HEADER >= changed + THRESHOLD_DELAY:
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
# Strobe cycle against the add cycle
# ----------------------------------------------------------------------------
def predicted_counts(seen, writes, lag_clear: int, lag_snapshot: int) -> list:
    """Counts of every snapshot in ``writes`` under one pair of lags.

    ``seen`` lists (header cycle, hits) by header cycle and ``writes`` lists
    (bits, w) in order. A crossing whose maxima header leaves in H is lost to a
    clear written in w when H - w <= ``lag_clear``, and is held by a snapshot
    written in w when H - w < ``lag_snapshot``. Both lags are the add cycle's
    distance before the header plus the strobe's delay after w, so equal lags
    mean that CLEAR and SNAPSHOT act in the same cycle after their write.
    """
    headers = [header for header, _ in seen]
    totals = np.zeros((len(seen) + 1, frames.NUM_BLOCKS), dtype=np.int64)
    totals[1:] = np.cumsum([hits for _, hits in seen], axis=0)
    counts, clear = [], None
    for bits, cycle in writes:
        if bits & SNAPSHOT and clear is not None:
            first = bisect.bisect_right(headers, clear + lag_clear)
            end = bisect.bisect_left(headers, cycle + lag_snapshot)
            counts.append([int(value) for value in totals[max(first, end)] - totals[first]])
        elif bits & SNAPSHOT:
            counts.append(None)
        if bits & CLEAR:
            clear = cycle
    return counts


def strobe_lags(seen, writes, observed) -> list:
    """Every (clear lag, snapshot lag) of LAG_SPAN that gives the observed counts."""
    return [(lag_clear, lag_snapshot)
            for lag_clear, lag_snapshot in itertools.product(LAG_SPAN, repeat=2)
            if predicted_counts(seen, writes, lag_clear, lag_snapshot) == observed]


def lag_errors(lags) -> list:
    """What a lag fit shows against both strobes meeting the add at MEETING_LAG."""
    if len(lags) != 1:
        return [f"the counts fit {len(lags)} pairs of lags (clear, snapshot): {lags}"]
    errors = []
    for name, lag in zip(("CLEAR", "SNAPSHOT"), lags[0]):
        if lag != MEETING_LAG:
            errors.append(f"{name} meets a crossing when written {lag} cycles before its "
                          f"header, not {MEETING_LAG}")
    return errors


@cocotb.test()
async def strobe_meets_a_count(dut):
    """CLEAR, SNAPSHOT and both swept cycle by cycle across the add cycle of a crossing.

    A crossing is added 15 cycles after its main release check and a MON_CTRL
    write acts in w + 1, so a strobe written MEETING_LAG cycles before a header
    acts in that crossing's add cycle. A CLEAR there loses the crossing and a
    SNAPSHOT leaves it out. The counts of the whole sweep must fit exactly
    that distance for both bits.
    """
    seed = seed_of("test_monitor", "strobe_meets_a_count")
    rng = np.random.default_rng(seed)
    images = {}
    env = await started(dut, seed, rng, images)
    regs = env.regs
    pins = Pins(keep=False).attach(env)
    threshold = 1

    await env.write(regs.REG_MON_THRESHOLD, threshold)
    await env.cycles(THRESHOLD_DELAY)

    # CLEAR then SNAPSHOT, each a cycle later against the crossings than the one before
    observed, writes = [], []
    target = env.cycle + 1
    for _ in range(STROBE_SWEEP):
        for bits, lead in ((CLEAR, 0), (SNAPSHOT, STROBE_GAP)):
            await env.until(target + lead)
            await env.write(regs.REG_MON_CTRL, bits)
            writes.append((bits, pins.last_write(regs.REG_MON_CTRL)))
        observed.append(await access.read_counts(env))
        target += STROBE_PERIOD

    # SNAPSHOT with CLEAR in one write, the crossing at the meeting cycle in neither
    chain = [(CLEAR, 1)] + [(SNAPSHOT | CLEAR, SPACING) for _ in range(STROBE_SWEEP)]
    results = await measure(env, pins, chain)
    await env.cycles(MAIN_TO_HEADER + 2 * frames.PHASES)
    writes += [(bits, cycle) for bits, cycle, _ in results]
    observed += [counts for bits, _, counts in results if bits & SNAPSHOT]

    seen = crossings_seen(env, images, lambda header: threshold)
    first, last = writes[0][1] - frames.PHASES, writes[-1][1] + MAIN_TO_HEADER + frames.PHASES
    seen = [(header, hits) for header, hits in seen if first <= header <= last]
    assert all(hits is not None for _, hits in seen), "a degraded crossing in the sweep"
    assert all(any(hits) for _, hits in seen), "a crossing without an occupied tower"

    # every write distance to the next header, once per cycle of a crossing
    headers = [header for header, _ in seen]
    for kind in (CLEAR, SNAPSHOT, SNAPSHOT | CLEAR):
        residues = {(headers[bisect.bisect_left(headers, cycle)] - cycle) % frames.PHASES
                    for bits, cycle in writes if bits == kind}
        assert len(residues) == frames.PHASES, f"MON_CTRL {kind} written at {sorted(residues)}"

    lags = strobe_lags(seen, writes, observed)
    dut._log.info(f"lags (clear, snapshot) that explain {len(observed)} snapshots: {lags}")
    errors = lag_errors(lags)
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# Probes of the lag fit
# ----------------------------------------------------------------------------
def probe_counts(clear_delay: int, snapshot_delay: int):
    """Headers every crossing, a sweep of writes, and the counts of a monitor whose add
    comes ADD_TO_HEADER cycles before the header and whose strobes act the given cycles after w.

    Within one cycle a snapshot goes first, then the add, then the clear.
    """
    rng = np.random.default_rng(seed_of("test_monitor", "strobe_meets_a_count"))
    seen = [(100 + frames.PHASES * index, [int(value) for value in rng.integers(1, 30, 8)])
            for index in range(280)]
    writes = []
    for step in range(STROBE_SWEEP):
        start = 140 + step * (2 * STROBE_GAP + 1)
        writes += [(CLEAR, start), (SNAPSHOT, start + STROBE_GAP)]
    events = [(header - ADD_TO_HEADER, 1, hits) for header, hits in seen]
    for bits, cycle in writes:
        if bits & SNAPSHOT:
            events.append((cycle + snapshot_delay, 0, None))
        if bits & CLEAR:
            events.append((cycle + clear_delay, 2, None))
    monitor, observed = spy.Monitor(), []
    for _, order, hits in sorted(events, key=lambda event: event[:2]):
        if order == 1:
            monitor.add(hits)
        else:
            monitor.control(snapshot=order == 0, clear=order == 2)
            if order == 0:
                observed.append(list(monitor.snapshot_counts))
    return seen, writes, observed


def test_lags_of_strobes_in_w_plus_1():
    lags = strobe_lags(*probe_counts(1, 1))
    assert lags == [(ADD_TO_HEADER + 1, ADD_TO_HEADER + 1)]
    assert lag_errors(lags) == []


def test_lags_tell_a_snapshot_a_cycle_late():
    lags = strobe_lags(*probe_counts(1, 2))
    assert lags == [(ADD_TO_HEADER + 1, ADD_TO_HEADER + 2)]
    assert len(lag_errors(lags)) == 1


def test_lags_tell_a_clear_a_cycle_early():
    lags = strobe_lags(*probe_counts(0, 1))
    assert lags == [(ADD_TO_HEADER, ADD_TO_HEADER + 1)]
    assert len(lag_errors(lags)) == 1


@pytest.mark.parametrize("delay", [0, 2])
def test_lags_tell_both_strobes_moved(delay):
    lags = strobe_lags(*probe_counts(delay, delay))
    assert lags == [(ADD_TO_HEADER + delay, ADD_TO_HEADER + delay)]
    assert len(lag_errors(lags)) == 2


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "counts_over_random_crossings",
    "clear_meets_a_count",
    "threshold_change_while_counting",
    "counted_modes",
    "strobe_meets_a_count",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_monitor(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

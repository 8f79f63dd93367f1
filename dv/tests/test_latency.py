# ============================================================================
# test_latency.py : input-to-output latency at the minimum alignment
# ============================================================================
import random
from dataclasses import fields

import cocotb
import numpy as np

import sim
from model import hcal, showers
from model.frames import Mode
from model.lanepath import NUM_LANES, PHASES, RX_VALID_LAT
from model.chip import OUT_MAXIMA
from model.selector import ELECTRON, HADRON, PHOTON, Slot
from tb.cases import seed_of
from tb.env import Delay
from test_failover import FailoverPlan, FailoverRun, used_lanes
from test_lane_path import ECAL_LANES, LanePath, Plan
from test_selector import SOURCE_LANES, SelectorPath, maxima_words, selector_bank

LIMIT = 39
BUDGET = 38
CROSSINGS = 40
LATEST = 11
CRC_POSITION = 9
LAST_PAYLOAD = 8


class LatencyRun(LanePath):
    """Crossings alternate between empty and every tower occupied."""

    def payloads(self, crossing):
        if crossing not in self.images:
            if crossing % 2:
                towers = self.rng.integers(1, 256, size=(showers.IMAGE_ROWS, showers.IMAGE_COLS))
            else:
                towers = np.zeros((showers.IMAGE_ROWS, showers.IMAGE_COLS), dtype=np.int64)
            preshower, bipad = showers.preshower_bits(self.rng, towers)
            self.images[crossing] = showers.crossing_payloads(towers, preshower, bipad)
        return self.images[crossing]


def phase_plan(phase: int, early: int) -> Plan:
    """The latest lane's CRC word in ``phase``, the main check ``RX_VALID_LAT - early`` after it.

    Every other lane arrives at least one cycle earlier.
    """
    rng = random.Random(seed_of("test_latency", "phase_plan") + phase)
    latest = PHASES + (phase - CRC_POSITION) % PHASES
    latencies = [rng.randrange(0, latest) for _ in range(NUM_LANES)]
    latencies[LATEST] = latest
    align, release = divmod(latest + CRC_POSITION + RX_VALID_LAT - early, PHASES)
    return Plan(seed=phase, crossings=CROSSINGS, latencies=latencies,
                delay=Delay(h_left=0, h_down=align - 1, align=align, phase=release),
                pid_lut=[rng.randrange(4) for _ in range(256)])


def measure(run: LatencyRun):
    """Maxima header cycle minus last payload word cycle, per crossing after the commit.

    The header cycles are the model's, which the comparison has matched with the pins.
    """
    env = run.env
    lane = run.plan.remap[LATEST]
    results = {}
    for crossing in range(run.commit_crossing, run.plan.crossings - 6):
        sent = env.serializer.sent[(lane, run.base + crossing)]
        check = run.release("main", crossing).check_cycle
        frame = next(f for f in run.result.frames[OUT_MAXIMA] if f.release.check_cycle == check)
        results[crossing] = run.env_cycle(frame.header_cycle) - (sent.cycle + LAST_PAYLOAD)
    return results


def selector_sources(rng, crossing):
    """Crossings alternate between no input and every input above every MIN_ET."""
    if crossing % 2:
        return maxima_words(rng, 200)
    return [[0] * 8 for _ in SOURCE_LANES]


SELECTOR_BANK = selector_bank(0x00FF, [Slot(100, PHOTON, 4), Slot(100, ELECTRON, 4),
                                       Slot(100, HADRON, 4)])


def selector_run(dut, plan, env=None):
    return SelectorPath(dut, plan, [SELECTOR_BANK], selector_sources, env)


async def check_latency(dut, phase, make_run, lanes):
    plan = phase_plan(phase, early=0)
    run = make_run(dut, plan)
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    crossing_phase = run.result.timeline.phase
    sent = run.env.serializer.sent[(LATEST, run.base + run.commit_crossing)]
    crc_cycle = run.model_cycle(sent.cycle + CRC_POSITION)
    assert crossing_phase[crc_cycle] == phase

    latencies = measure(run)
    values = sorted(set(latencies.values()))
    run.env.dut._log.info(f"phase {phase}: last payload word to maxima header {values} cycles")
    assert len(values) == 1 and max(values) <= LIMIT, f"latencies {values}, limit {LIMIT}"
    assert values == [BUDGET], f"latencies {values}, budget {BUDGET}"
    for crossing in latencies:
        rel = run.release("main", crossing)
        assert not rel.degraded and all(rel.passed[lane] for lane in lanes)

    # one cycle less alignment: the latest lane misses every crossing
    plan = phase_plan(phase, early=1)
    early = make_run(dut, plan, run.env)
    await early.follow(run)
    await early.sync()
    await early.crossings(plan.crossings)
    await early.finish()
    early.check()
    for crossing in range(early.commit_crossing, plan.crossings - 6):
        rel = early.release("main", crossing)
        assert rel.degraded and not rel.passed[LATEST]
        assert all(rel.passed[lane] for lane in lanes if lane != LATEST)


@cocotb.test()
@cocotb.parametrize(phase=list(range(PHASES)))
async def latency_at_phase(dut, phase):
    """Fixed latency at the minimum alignment, and one cycle less drops the latest lane."""
    await check_latency(dut, phase, LatencyRun, ECAL_LANES)


@cocotb.test()
@cocotb.parametrize(phase=list(range(PHASES)))
async def latency_in_selector_mode(dut, phase):
    """Selector mode at the minimum alignment, empty and fully occupied crossings in turn."""
    await check_latency(dut, phase, selector_run, SOURCE_LANES)


class HcalLatencyRun(FailoverRun):
    """HCAL crossings alternate between empty and every tower and ECAL maximum occupied."""

    def payloads(self, crossing):
        if crossing not in self.images:
            towers = np.zeros((showers.IMAGE_ROWS, showers.IMAGE_COLS), dtype=np.int64)
            lanes = showers.crossing_payloads(towers)
            if crossing % 2:
                towers = self.rng.integers(1, 256, size=(showers.IMAGE_ROWS, showers.IMAGE_COLS))
                lanes = showers.crossing_payloads(towers)
                for lane in range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES):
                    lanes[lane] = [int(word) for word in self.rng.integers(1, 1 << 16, size=8)]
            self.images[crossing] = lanes
        return self.images[crossing]


def hcal_phase_plan(phase: int) -> FailoverPlan:
    """The ECAL plan of ``phase`` in HCAL mode, every quadrant matching on slot 0."""
    plan = phase_plan(phase, early=0)
    settings = {item.name: getattr(plan, item.name) for item in fields(Plan)}
    lut = [[0xFFFFFFFF] * hcal.LUT_ROWS] + [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS - 1)]
    route = [[index % hcal.ECAL_MAXIMA, None, None, None]
             for index in range(hcal.BLOCKS * hcal.QUADRANTS)]
    return FailoverPlan(**settings, mode=Mode.HCAL, failover_en=0, spare_en=0, route=route,
                        hcal_lut=lut)


@cocotb.test()
@cocotb.parametrize(phase=list(range(PHASES)))
async def hcal_latency_at_phase(dut, phase):
    """HCAL mode: fixed latency at the minimum alignment with the combiner adding energy."""
    plan = hcal_phase_plan(phase)
    run = HcalLatencyRun(dut, plan)
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    latencies = measure(run)
    values = sorted(set(latencies.values()))
    run.env.dut._log.info(f"HCAL phase {phase}: last payload word to maxima header {values} cycles")
    assert len(values) == 1 and max(values) <= LIMIT, f"latencies {values}, limit {LIMIT}"
    assert values == [BUDGET], f"latencies {values}, budget {BUDGET}"
    maxima = {frame.release.check_cycle: frame for frame in run.result.frames[OUT_MAXIMA]}
    added = 0
    for crossing in latencies:
        rel = run.release("main", crossing)
        assert not rel.degraded and all(rel.passed[lane] for lane in used_lanes(Mode.HCAL))
        added += any(word >> 16 & 1 for word in maxima[rel.check_cycle].words[1:9])
    assert added, "the combiner added no ECAL energy"


def test_latency():
    sim.run(sim.TOP, __file__)

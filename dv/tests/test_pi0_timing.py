# ============================================================================
# test_pi0_timing.py : pion tag through restarts, latency and full load
# ============================================================================
import random
from collections import Counter
from dataclasses import replace
from typing import Dict, List, Sequence, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, hcal, pi0, selector, showers
from model.chip import OUT_CAND, OUT_MAXIMA
from model.config import BankConfig
from model.frames import FRAME_WORDS, Mode
from model.lanepath import BCR_EFFECT, NUM_LANES, PHASES
from model.selector import HADRON, PHOTON, PION, Slot
from tb.cases import seed_of
from tb.env import Delay
from test_cluster_path import (Plan as ClusterPlan, bank_for, check_frames, commit_banks,
                               ecal_lanes, expected_results, finish, irq_record, outcome_at_end,
                               plan_env, program, used_lanes)
from test_failover import failover_plan
from test_lane_path import random_plan, restart_flags, restart_skip, schedule_starts, with_align
from test_latency import (BUDGET, LIMIT, HcalLatencyRun, LatencyRun, check_latency,
                          hcal_phase_plan, measure)
from test_position_restart import ALIGN, BCR_OFFSET, LEAD, ORBIT, POOL, SPACING, RestartRun
from test_selector import SOURCE_LANES, SelectorPath, selector_bank, selector_crossings

MODULE      = "test_pi0_timing"
MASS_MAX    = (1 << 31) - 1
FULL_WINDOW = (0, MASS_MAX)
TYPE_LSB    = 20
SHOWERS     = (4, 10)
DEAD_TIME   = 2000

# shares of PID LUT entries with no flag, photon only, electron only and both flags
LUT_SHARES  = (0.10, 0.60, 0.15, 0.15)


# ----------------------------------------------------------------------------
# Pion settings and stimulus
# ----------------------------------------------------------------------------
def photon_lut(rng) -> List[int]:
    """PID LUT whose entries are mostly photon only, so most maxima pair."""
    return [int(value) for value in rng.choice(4, size=256, p=LUT_SHARES)]


def with_pion(bank: BankConfig, enable: int = 1, min_et: int = 0,
              window: Tuple[int, int] = FULL_WINDOW) -> BankConfig:
    return replace(bank, pi0_enable=enable, pi0_min_et=min_et, pi0_mass_lo=window[0],
                   pi0_mass_hi=window[1])


def pion_words(regs, bank: BankConfig) -> Dict[int, int]:
    """Banked offset and value of PI0_CTRL, PI0_MASS_LO and PI0_MASS_HI."""
    control = (bank.pi0_min_et << regs.BK_PI0_CTRL_MIN_ET_SHIFT
               | bank.pi0_enable << regs.BK_PI0_CTRL_ENABLE_SHIFT)
    return {regs.BK_PI0_CTRL: control, regs.BK_PI0_MASS_LO: bank.pi0_mass_lo,
            regs.BK_PI0_MASS_HI: bank.pi0_mass_hi}


async def write_pion(env, bank: BankConfig):
    regs = env.regs
    for offset, value in pion_words(regs, bank).items():
        await env.write(regs.BANK_SHADOW_BASE + offset, value)


def mass_figures(images: Sequence, bank: BankConfig) -> List[int]:
    """M of the leading photon pair of every image that has one, whatever the window."""
    untagged = replace(bank, pi0_enable=0)
    paired = with_pion(bank, min_et=bank.pi0_min_et)
    figures = []
    for lanes in images:
        words = cluster.crossing_result(lanes, untagged).unerased_words
        found = pi0.pair(words, paired)
        if found is not None:
            figures.append(found[2])
    return figures


def mass_window(figures: Sequence[int], low: float, high: float) -> Tuple[int, int]:
    """Window from the ``low`` to the ``high`` quantile of the mass figures."""
    ordered = sorted(figures)
    assert ordered, "no photon pair in the images"
    last = len(ordered) - 1
    return ordered[int(low * last)], ordered[int(high * last)]


def pion_sources(rng, crossing: int = 0, low: int = 1, high: int = 600,
                 zero: float = 0.25) -> List[List[int]]:
    """Source maxima with one or two leads on most lanes, partners anywhere in the lane."""
    shape = (selector.NUM_SOURCES, selector.NUM_BLOCKS)
    et = rng.integers(low, high, size=shape)
    et[rng.random(shape) < zero] = 0
    address = rng.integers(0, 64, size=shape)
    flags = rng.integers(0, 4, size=shape)
    offsets = rng.integers(0, 256, size=shape)
    words = et | address << 10 | flags << 16 | offsets << 18
    lanes = [[int(value) for value in lane] for lane in words]
    for lane in lanes:
        leads = int(rng.random() < 0.7) + int(rng.random() < 0.2)
        for block in rng.choice(selector.NUM_BLOCKS, size=leads, replace=False):
            lane[int(block)] |= pi0.tag_field(int(rng.integers(0, selector.NUM_BLOCKS)))
    return lanes


def tags_of(payload: Sequence[int]) -> Tuple[Tuple[int, int], ...]:
    """(lead, partner) of every word with bit 26 set."""
    return tuple((block, word >> pi0.PARTNER_LSB & pi0.PARTNER_MASK)
                 for block, word in enumerate(payload) if word >> pi0.LEAD_BIT & 1)


def pion_candidates(payload: Sequence[int]) -> int:
    return sum(1 for word in payload if word and word >> TYPE_LSB & 3 == PION)


def candidate_words(lane: int, payload: Sequence[int]) -> List[int]:
    """Candidate words of a selector frame, without the offset words of the maxima lane."""
    return list(payload[:selector.SLOT_WORDS]) if lane == OUT_MAXIMA else list(payload)


# ----------------------------------------------------------------------------
# Restart sweep
# ----------------------------------------------------------------------------
class PionRestartRun(RestartRun):
    """Crossings whose leading photon pairs differ from one crossing to the next."""

    def __init__(self, dut, plan, window_shares: Tuple[float, float] = (0.0, 1.0)):
        super().__init__(dut, plan)
        self.window_shares = window_shares
        self.window = FULL_WINDOW

    def payloads(self, crossing: int) -> List[List[int]]:
        key = crossing % self.plan.pool
        if key not in self.images:
            if self.plan.mode == Mode.SELECTOR:
                lanes = pion_sources(self.rng, crossing)
                lanes += [[0] * 8 for _ in range(NUM_LANES - len(lanes))]
            else:
                towers = showers.shower_image(self.rng, showers=int(self.rng.integers(*SHOWERS)))
                lanes = ecal_lanes(towers, self.rng)
            self.images[key] = lanes
        return self.images[key]

    def bank(self) -> BankConfig:
        return with_pion(super().bank(), window=self.window)

    def key_in_progress(self, effect: int) -> int:
        """Pool image read by the main point in the schedule crossing that a restart in
        ``effect`` cuts."""
        delay = self.plan.delay
        schedule, _ = self.env.timeline.locate(effect - 1 - delay.phase)
        return (schedule - delay.align - self.base) % self.plan.pool

    async def configure(self):
        if self.plan.mode == Mode.ECAL:
            images = [self.payloads(crossing) for crossing in range(self.plan.pool)]
            self.window = mass_window(mass_figures(images, self.bank()), *self.window_shares)
        await super().configure()
        await write_pion(self.env, self.bank())


def pion_keys(run: PionRestartRun) -> set:
    """Pool images that the model gives a tag or a type-3 candidate."""
    bank, keys = run.bank(), set()
    for key in range(run.plan.pool):
        lanes = run.payloads(key)
        if run.plan.mode == Mode.SELECTOR:
            outcome = selector.crossing_result(lanes, bank, 0)
            found = pion_candidates(outcome.cand_words + outcome.max_words[:selector.SLOT_WORDS])
        else:
            found = tags_of(cluster.crossing_result(lanes, bank).max_words)
        if found:
            keys.add(key)
    assert len(keys) > run.plan.pool // 3, f"pions in pool images {sorted(keys)} only"
    return keys


def compared_frames(run: PionRestartRun):
    """(lane, model frame) of every maxima and candidate frame that the comparison covers."""
    start = run.schedule_start(0)
    end = len(run.result.timeline.phase) - FRAME_WORDS
    for lane in (OUT_MAXIMA, OUT_CAND):
        for frame in run.result.frames[lane]:
            if frame.release.check_cycle >= start and frame.header_cycle <= end \
                    and not run._skipped(frame.header_cycle):
                yield lane, frame


def tagged_after(run: PionRestartRun) -> Counter:
    """Clean frames compared, and those among them that carry a tag or a type-3 candidate."""
    seen = Counter()
    for lane, frame in compared_frames(run):
        payload = frame.words[1:9]
        seen["frames"] += 1
        if run.plan.mode == Mode.SELECTOR:
            seen["pions"] += bool(pion_candidates(candidate_words(lane, payload)))
        elif tags_of(payload):
            seen["pions"] += 1
            seen[tags_of(payload)] += 1
    return seen


def cut_crossings_tagged(run: PionRestartRun) -> List[str]:
    """The crossing read in the schedule crossing that each restart cuts must hold a pion."""
    errors = []
    releases = run.result.releases["main"]
    for pulse in run.result.timeline.bcr_errors:
        cut = max((rel for rel in releases if rel.check_cycle < pulse + BCR_EFFECT),
                  key=lambda rel: rel.check_cycle)
        if run.plan.mode == Mode.SELECTOR:
            outcome = selector.crossing_result(cut.lanes, cut.bank, cut.bx)
            found = pion_candidates(outcome.cand_words + outcome.max_words[:selector.SLOT_WORDS])
        else:
            found = tags_of(cluster.crossing_result(cut.lanes, cut.bank).max_words)
        if not found:
            errors.append(f"the crossing cut by the restart in cycle {pulse} has no pion")
    return errors


def log_differences(run, count: int = 4):
    """Expected and seen payload words of the first frames that differ, with their XOR."""
    shown = 0
    for lane, frame in compared_frames(run):
        seen, _ = run.out_words(lane, frame.header_cycle)
        if seen == frame.words or shown >= count:
            continue
        shown += 1
        run.dut._log.error(
            f"lane {lane} BX {frame.bx}: expected "
            f"{' '.join(f'{word:08x}' for word in frame.words[1:9])}, seen "
            f"{' '.join(f'{word:08x}' for word in seen[1:9])}, XOR "
            f"{' '.join(f'{a ^ b:08x}' for a, b in zip(frame.words[1:9], seen[1:9]))}")


async def sweep(dut, name: str, mode: int, phase: int, **run_options):
    """A timeline-moving BCR at each schedule offset 0 to 9, SPACING crossings apart.

    Every frame outside the restart windows is compared whole with the model,
    the tag and the type-3 candidates included.
    """
    seed = seed_of(MODULE, name)
    rng = np.random.default_rng(seed)
    plan = failover_plan(seed, mode, orbit=ORBIT, bcr_offset=BCR_OFFSET, pool=POOL,
                         failover_en=0, spare_en=0, pid_lut=photon_lut(rng))
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    plan.delay = Delay(phase=phase)
    with_align(plan, ALIGN)
    if mode == Mode.SELECTOR:
        plan.source_kind = 0x0300
        plan.sel_slots = [(300, PION, 4), (100, PHOTON, 4), (700, PION, 2)]
    plan.crossings = LEAD + PHASES * (SPACING + POOL) + SPACING
    run = PionRestartRun(dut, plan, **run_options)
    await run.start()
    await run.sync()
    env = run.env

    # each restart waits a few whole crossings for a crossing with a pion to be in progress
    pions = pion_keys(run)
    offsets = []
    for step in range(PHASES):
        effect = run.effect() + PHASES * SPACING + step
        while run.key_in_progress(effect) not in pions:
            effect += PHASES
        offsets.append((step - phase) % PHASES)
        await run.restart_at(effect)
    await env.until(run.bcr_cycles[-1] + PHASES * SPACING)
    await run.finish()

    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == PHASES, timeline.bcr_errors
    assert sorted(offsets) == list(range(PHASES)), offsets
    for error in timeline.bcr_errors:
        run.skip_windows.append(restart_skip(timeline, error))
    seen = tagged_after(run)
    pairs = len([key for key in seen if isinstance(key, tuple)])
    dut._log.info(f"restarts at schedule offsets {offsets}, window {run.window}, "
                  f"{seen['frames']} clean frames compared, {seen['pions']} with a pion, "
                  f"{pairs} distinct lead and partner pairs")
    errors = (run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
              + cut_crossings_tagged(run))
    if errors:
        log_differences(run)
    assert not errors, "\n".join(errors[:8])

    for error in timeline.bcr_errors:
        starts = schedule_starts(timeline, error)
        after = [rel for rel in run.result.releases["main"]
                 if starts[32] <= rel.check_cycle < starts[SPACING - 1]]
        assert after and not any(rel.degraded for rel in after), f"restart in cycle {error}"
    assert seen["pions"] > seen["frames"] // 3, f"only {seen['pions']} frames with a pion"
    if mode == Mode.ECAL:
        assert pairs >= POOL // 2, f"only {pairs} distinct tags"


@cocotb.test()
async def restart_ecal(dut):
    """ECAL mode, 2x2 clusters, a window that leaves the heaviest pairs untagged."""
    await sweep(dut, "restart_ecal", Mode.ECAL, 6, window_shares=(0.0, 0.8))


@cocotb.test()
async def restart_selector(dut):
    """Selector mode with two type-3 slots beside a photon slot, release phase 3."""
    await sweep(dut, "restart_selector", Mode.SELECTOR, 3)


# ----------------------------------------------------------------------------
# Latency with pions
# ----------------------------------------------------------------------------
PION_ON = {"enable": 1, "min_et": 20, "window": FULL_WINDOW}


class FollowOn:
    """A run made on the environment of an earlier run starts behind it, after a reset."""

    previous = None

    async def start(self):
        if self.previous is None:
            await super().start()
        else:
            await self.follow(self.previous)


class PionLatencyRun(FollowOn, LatencyRun):
    """Empty and fully occupied ECAL crossings in turn, with ENABLE set."""

    def bank(self) -> BankConfig:
        return with_pion(super().bank(), **PION_ON)

    async def configure(self):
        await super().configure()
        await write_pion(self.env, self.bank())


class PionHcalLatencyRun(HcalLatencyRun):
    """HCAL crossings whose ECAL maxima carry tags, with ENABLE set."""

    def payloads(self, crossing):
        if crossing not in self.images:
            lanes = super().payloads(crossing)
            if crossing % 2:
                for lane in range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES):
                    block = int(self.rng.integers(0, 8))
                    lanes[lane][block] |= pi0.tag_field(int(self.rng.integers(0, 8)))
        return self.images[crossing]

    def bank(self) -> BankConfig:
        return with_pion(super().bank(), **PION_ON)

    async def configure(self):
        await super().configure()
        await write_pion(self.env, self.bank())


class PionSelectorRun(FollowOn, SelectorPath):
    pass


PION_SELECTOR_BANK = selector_bank(0xF000, [Slot(100, PION, 4), Slot(100, PHOTON, 4),
                                            Slot(100, HADRON, 4)])


def pion_latency_sources(rng, crossing):
    """No input and every input above every MIN_ET, in turn."""
    if crossing % 2:
        return pion_sources(rng, crossing, low=200, high=1024, zero=0.0)
    return [[0] * 8 for _ in SOURCE_LANES]


def pion_lut_plan(plan, phase: int):
    plan.pid_lut = photon_lut(np.random.default_rng(seed_of(MODULE, "latency") + phase))
    return plan


class Runs:
    """Run factory for check_latency that keeps every phase on one environment."""

    def __init__(self, make):
        self.make = make
        self.made = []

    def __call__(self, dut, plan, env=None):
        last = self.made[-1] if self.made else None
        run = self.make(dut, plan, env or (last.env if last else None))
        if env is None and last is not None:
            run.previous = last
        self.made.append(run)
        return run

    def measured(self):
        """The run of the last phase at the minimum alignment."""
        return self.made[-2]


def maxima_payloads(run) -> List[List[int]]:
    """Maxima payloads of the measured crossings, as the comparison matched them at the pins."""
    payloads = []
    for crossing in measure(run):
        check = run.release("main", crossing).check_cycle
        frame = next(f for f in run.result.frames[OUT_MAXIMA] if f.release.check_cycle == check)
        words, _ = run.out_words(OUT_MAXIMA, frame.header_cycle)
        payloads.append(words[1:9])
    return payloads


async def ecal_latency(dut, phase: int, runs: Runs) -> int:
    await check_latency(dut, phase, runs, used_lanes(Mode.ECAL))
    run = runs.measured()
    tagged = sum(1 for payload in maxima_payloads(run) if tags_of(payload))
    assert tagged >= len(measure(run)) // 3, f"phase {phase}: {tagged} tagged crossings"
    return tagged


async def hcal_latency(dut, phase: int, runs: Runs) -> int:
    plan = pion_lut_plan(hcal_phase_plan(phase), phase)
    last = runs.made[-1] if runs.made else None
    run = PionHcalLatencyRun(dut, plan, last.env if last else None)
    runs.made.append(run)
    await run.start_after(last)
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    values = sorted(set(measure(run).values()))
    assert len(values) == 1 and max(values) <= LIMIT, f"latencies {values}, limit {LIMIT}"
    assert values == [BUDGET], f"latencies {values}, budget {BUDGET}"

    # tags arrive on the ECAL maxima lanes, and none leaves on the HCAL maxima
    sent = sum(1 for crossing in measure(run)
               for lane in range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES)
               if tags_of(run.payloads(crossing)[lane]))
    leaked = [payload for payload in maxima_payloads(run)
              if any(word & pi0.TAG_MASK for word in payload)]
    assert sent and not leaked, f"{sent} tagged inputs, HCAL maxima with bits 29:26 {leaked[:2]}"
    return sent


async def selector_latency(dut, phase: int, runs: Runs) -> int:
    await check_latency(dut, phase, runs, SOURCE_LANES)
    run = runs.measured()
    pions = sum(pion_candidates(run.seen_payloads(crossing)[1]) for crossing in measure(run))
    assert pions, f"phase {phase}: no type-3 candidate"
    return pions


async def latency_sweep(dut, check, make=None):
    runs = Runs(make)
    found = {}
    for phase in range(PHASES):
        found[phase] = await check(dut, phase, runs)
    dut._log.info(f"{BUDGET} cycles at arrival phases 0 to 9, pions per phase {found}")


@cocotb.test()
async def latency_ecal(dut):
    """ECAL latency 38 cycles at every arrival phase, empty and full crossings, ENABLE set."""
    def make(dut_, plan, env):
        phase = plan.seed
        return PionLatencyRun(dut_, pion_lut_plan(plan, phase), env)

    await latency_sweep(dut, ecal_latency, make)


@cocotb.test()
async def latency_hcal(dut):
    """HCAL latency 38 cycles at every arrival phase with tagged ECAL inputs and ENABLE set."""
    await latency_sweep(dut, hcal_latency)


@cocotb.test()
async def latency_selector(dut):
    """Selector latency 38 cycles at every arrival phase with a type-3 slot."""
    def make(dut_, plan, env):
        return PionSelectorRun(dut_, plan, [PION_SELECTOR_BANK], pion_latency_sources, env)

    await latency_sweep(dut, selector_latency, make)


# ----------------------------------------------------------------------------
# No dead time
# ----------------------------------------------------------------------------
async def execute_with_pions(dut, plan: ClusterPlan):
    """The cluster-path run of a plan whose banks also program the PI0 registers."""
    env = await plan_env(dut, plan)
    for crossing, lanes in enumerate(plan.lanes):
        for lane in used_lanes(plan.mode):
            env.serializer.set_payload(lane, crossing, lanes[lane])
    irq_samples = await irq_record(env, plan)

    async def write_bank(known: Dict[int, int], bank: BankConfig, index: int):
        await program(env, known, bank)
        for offset, value in pion_words(env.regs, bank).items():
            if known.get(offset) != value:
                await env.write(env.regs.BANK_SHADOW_BASE + offset, value)
                known[offset] = value

    bcr_cycle, commits = await commit_banks(env, plan, write_bank)
    return await outcome_at_end(env, plan, commits, irq_samples, bcr_cycle)


@cocotb.test()
async def no_dead_time_ecal(dut):
    """2,000 consecutive crossings with every tower nonzero and pions tagged, every frame checked."""
    rng = np.random.default_rng(seed_of(MODULE, "no_dead_time_ecal"))
    lanes = [ecal_lanes(showers.full_image(rng), rng) for _ in range(DEAD_TIME + 6)]
    banks = [bank_for(Mode.ECAL, pid_lut=photon_lut(rng)),
             bank_for(Mode.ECAL, cluster3=1, fraction=10, erase=1, pid_lut=photon_lut(rng))]
    sample = lanes[:200]
    banks[0] = with_pion(banks[0], window=mass_window(mass_figures(sample, banks[0]), 0.1, 0.7))
    banks[1] = with_pion(banks[1], min_et=60,
                         window=mass_window(mass_figures(sample, banks[1]), 0.0, 0.6))
    plan = ClusterPlan(Mode.ECAL, banks, lanes, commit_gap=DEAD_TIME // 2)
    outcome = await execute_with_pions(dut, plan)
    results = expected_results(plan, outcome)
    check_frames(outcome, results)
    finish(outcome)

    checked = [crossing for crossing, (epoch, _, _, _) in enumerate(results) if epoch]
    assert len(checked) >= DEAD_TIME, f"only {len(checked)} crossings under a programmed bank"
    tags = Counter(tags_of(results[crossing][2].max_words) for crossing in checked)
    tagged = len(checked) - tags[()]
    dut._log.info(f"{len(checked)} crossings checked, {tagged} tagged, {len(tags) - 1} "
                  f"distinct lead and partner pairs, windows "
                  f"{[(bank.pi0_mass_lo, bank.pi0_mass_hi) for bank in banks]}")
    assert tagged >= len(checked) // 3 and tags[()] >= len(checked) // 10, \
        f"{tagged} of {len(checked)} crossings tagged"
    for epoch in (1, 2):
        assert any(results[crossing][0] == epoch and tags_of(results[crossing][2].max_words)
                   for crossing in checked), f"no tag under bank {epoch}"


@cocotb.test()
async def no_dead_time_selector(dut):
    """2,000 consecutive selector crossings with every input nonzero and type-3 slots."""
    seed = seed_of(MODULE, "no_dead_time_selector")
    plan = random_plan(seed, crossings=DEAD_TIME + 20)
    banks = [selector_bank(0x8001, [Slot(500, PION, 4), Slot(300, PHOTON, 4),
                                    Slot(200, PION, 3)])]

    def sources(rng, crossing):
        return pion_sources(rng, crossing, zero=0.0)

    run = SelectorPath(dut, plan, banks, sources)
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    crossings = selector_crossings(run)
    assert len(crossings) >= DEAD_TIME, f"only {len(crossings)} selector crossings"
    headers = [run.frame(OUT_MAXIMA, n).header_cycle for n in crossings]
    assert all(b - a == PHASES for a, b in zip(headers, headers[1:])), "frames not back to back"
    assert not any(run.release("main", n).degraded for n in crossings)
    pions = [sum(pion_candidates(candidate_words(lane, payload))
                 for lane, payload in zip((OUT_MAXIMA, OUT_CAND), run.seen_payloads(n)))
             for n in crossings]
    dut._log.info(f"{len(crossings)} consecutive selector crossings checked, "
                  f"{sum(pions)} type-3 candidates")
    assert all(pions), f"{pions.count(0)} crossings without a type-3 candidate"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "restart_ecal",
    "restart_selector",
    "latency_ecal",
    "latency_hcal",
    "latency_selector",
    "no_dead_time_ecal",
    "no_dead_time_selector",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pi0_timing(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

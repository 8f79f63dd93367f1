# ============================================================================
# test_selector.py : selector mode at the pins
# ============================================================================
from dataclasses import replace
from typing import Callable, List, Optional, Sequence

import cocotb
import numpy as np
import pytest

import sim
from model import frames, selector
from model.chip import OUT_CAND, OUT_MAXIMA, ChipModel, Commit
from model.config import BankConfig
from model.frames import FrameType, Mode
from model.lanepath import NUM_LANES, PHASES, RX_VALID_LAT
from model.selector import ELECTRON, HADRON, PHOTON, Slot
from tb.cases import seed_of, seeds_of
from tb.commits import commit_in_turn
from tb.env import model_inputs
from tb.reset import pulse_reset
from tb.serializer import Fault
from test_lane_path import LanePath, Plan, random_plan

SOURCE_LANES  = list(range(selector.NUM_SOURCES))
ET_MAX        = 1023
FLAG_PHOTON   = 1
FLAG_ELECTRON = 2
COMMIT_MARGIN = 24
POLL_LIMIT    = 300
LATENCY_LIMIT = 39
LATENCY_TOTAL = 38


# ----------------------------------------------------------------------------
# Source maxima
# ----------------------------------------------------------------------------
def maxima_words(rng, low: int = 0, high: int = ET_MAX + 1, zero: float = 0.0,
                 junk: bool = False) -> List[List[int]]:
    """16 source lanes of eight maxima words with random flags and addresses."""
    shape = (selector.NUM_SOURCES, selector.NUM_BLOCKS)
    et = rng.integers(low, high, size=shape)
    et[rng.random(shape) < zero] = 0
    address = rng.integers(0, 64, size=shape)
    flags = rng.integers(0, 4, size=shape)
    extra = rng.integers(0, 1 << 14, size=shape) if junk else np.zeros(shape, dtype=np.int64)
    words = et | address << 10 | flags << 16 | extra << 18
    return [[int(value) for value in lane] for lane in words]


def mixed_sources(rng, crossing: int) -> List[List[int]]:
    """Wide, tied, sparse and fully occupied crossings in turn."""
    style = crossing % 4
    if style == 0:
        return maxima_words(rng, junk=True)
    if style == 1:
        base = int(rng.integers(0, ET_MAX - 8))
        return maxima_words(rng, base, base + 8)
    if style == 2:
        return maxima_words(rng, zero=0.9)
    return maxima_words(rng, 1)


def full_sources(rng, crossing: int) -> List[List[int]]:
    return maxima_words(rng, 1)


def selector_bank(kind: int, slots: Sequence[Slot], **changes) -> BankConfig:
    bank = BankConfig(chip_mode=Mode.SELECTOR, lane_enable=(1 << len(SOURCE_LANES)) - 1,
                      source_kind=kind,
                      sel_slots=[(slot.min_et, slot.ptype, slot.count) for slot in slots])
    return replace(bank, **changes)


def random_slots(rng) -> List[Slot]:
    return [Slot(int(rng.integers(0, 700)), int(rng.integers(0, 3)), int(rng.integers(0, 5)))
            for _ in range(3)]


# ----------------------------------------------------------------------------
# Selector-mode run
# ----------------------------------------------------------------------------
class SelectorPath(LanePath):
    """One chip in selector mode, with the banks of epochs 1, 2 and so on."""

    def __init__(self, dut, plan: Plan, banks: Sequence[BankConfig],
                 make_sources: Callable = mixed_sources, env=None):
        super().__init__(dut, plan, env)
        self.logical_of = {plan.remap[lane]: lane for lane in SOURCE_LANES}
        self.banks = [self.placed(bank) for bank in banks]
        self.make_sources = make_sources
        self.later_commits: List[tuple] = []

    def placed(self, bank: BankConfig) -> BankConfig:
        """The bank with the run's remap and output lane IDs."""
        return replace(bank, remap=list(self.plan.remap), out_lane_id=list(self.plan.out_lane_id))

    def payloads(self, crossing: int) -> List[List[int]]:
        if crossing not in self.images:
            sources = self.make_sources(self.rng, crossing)
            self.images[crossing] = ([list(lane) for lane in sources]
                                     + [[0] * frames.PAYLOAD_WORDS
                                        for _ in range(NUM_LANES - len(SOURCE_LANES))])
        return self.images[crossing]

    def frame_type(self, logical: int) -> int:
        return FrameType.MAXIMA

    def bank(self) -> BankConfig:
        return self.banks[0]

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    async def configure(self):
        await super().configure()
        await self.write_selector(self.banks[0])

    async def write_selector(self, bank: BankConfig):
        env, regs = self.env, self.regs
        await env.write(self.shadow(regs.BK_MODE), bank.chip_mode)
        await env.write(self.shadow(regs.BK_SOURCE_KIND), bank.source_kind)
        for index, (min_et, ptype, count) in enumerate(bank.sel_slots):
            await env.write(self.shadow(regs.BK_SEL_SLOT0) + 4 * index,
                            Slot(min_et, ptype, count).pack())

    async def write_bank(self, bank: BankConfig):
        """Every field that a selector-mode crossing reads, into the shadow bank."""
        env, regs = self.env, self.regs
        await env.write(self.shadow(regs.BK_LANE_ENABLE), bank.lane_enable)
        await env.write(self.shadow(regs.BK_OUT_LANE_ID),
                        sum(value << (8 * index) for index, value in enumerate(bank.out_lane_id)))
        for lane in SOURCE_LANES:
            await env.write(self.shadow(regs.BK_REMAP0) + 4 * lane, bank.remap[lane])
        await self.write_selector(bank)

    async def wait_status(self, mask: int, value: int):
        for _ in range(POLL_LIMIT):
            if await self.env.read(self.regs.REG_STATUS) & mask == value:
                return
            await self.env.cycles(PHASES)
        raise AssertionError(f"STATUS & 0x{mask:x} never became 0x{value:x}")

    async def commit_next(self, bank: BankConfig, ahead: int = 2) -> int:
        """Program ``bank`` once the shadow is free and commit it under traffic.

        Returns the first crossing, counted from the first BCR, of the new epoch.
        """
        env, regs, plan = self.env, self.regs, self.plan
        await self.wait_status(regs.STATUS_ARMED_MASK, 0)
        await self.wait_status(regs.STATUS_SHADOW_FREE_MASK, regs.STATUS_SHADOW_FREE_MASK)
        bank = self.placed(bank)
        await self.write_bank(bank)

        first = self.effect(0) + plan.delay.phase
        crossing = -(-(env.cycle + COMMIT_MARGIN - first) // PHASES) - plan.delay.h_left + ahead
        commit_bx = (plan.bcr_offset + crossing) % plan.orbit
        await env.write(regs.REG_COMMIT_BX, commit_bx)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        assert env.cycle + 2 < first + PHASES * (crossing + plan.delay.h_left)
        self.banks.append(bank)
        self.later_commits.append((env.cycle, commit_bx))
        return crossing

    def run_model(self):
        """Chip model over the recorded pins, with every commit of the run."""
        plan = self.plan
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        commits = [Commit(arm_cycle=self.model_cycle(self.arm_cycle),
                          commit_bx=(plan.bcr_offset + self.commit_crossing) % plan.orbit)]
        commits += [Commit(arm_cycle=self.model_cycle(cycle), commit_bx=bx)
                    for cycle, bx in self.later_commits]
        banks = {0: BankConfig(), **{epoch + 1: bank for epoch, bank in enumerate(self.banks)}}
        self.result = ChipModel(self.setup_config(), banks, commits).run(
            words, valid, bcr, setup_writes=self.sync_setup_writes())
        return self.result

    # ------------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------------
    def frame(self, lane: int, crossing: int):
        check = self.release("main", crossing).check_cycle
        return next(f for f in self.result.frames[lane] if f.release.check_cycle == check
                    and f.release.point == "main")

    def seen_payloads(self, crossing: int) -> tuple:
        """Maxima and candidate payloads of a crossing as they left the pins."""
        payloads = []
        for lane in (OUT_MAXIMA, OUT_CAND):
            words, _ = self.out_words(lane, self.frame(lane, crossing).header_cycle)
            payloads.append(words[1:1 + frames.PAYLOAD_WORDS])
        return tuple(payloads)

    def outcome(self, crossing: int, bank: BankConfig) -> selector.SelectorResult:
        rel = self.release("main", crossing)
        return selector.crossing_result(rel.lanes, bank, rel.bx)


async def selector_run(dut, plan: Plan, banks, make_sources=mixed_sources,
                       crossings: Optional[int] = None) -> SelectorPath:
    run = SelectorPath(dut, plan, banks, make_sources)
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings if crossings is None else crossings)
    return run


async def finish_and_check(run: SelectorPath):
    await run.finish()
    run.check()


def selector_crossings(run: SelectorPath) -> List[int]:
    """Crossings after the first commit whose frames were compared."""
    last = run.plan.crossings - 6
    return [n for n in range(run.commit_crossing, last)
            if run.release("main", n).bank.chip_mode == Mode.SELECTOR]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def random_crossings(dut):
    """Random maxima, skews, remap, SOURCE_KIND and slots, then two source lanes disabled."""
    seed = seed_of("test_selector", "random_crossings")
    rng = np.random.default_rng(seed)
    plan = random_plan(seed, crossings=90)
    disabled = (1 << 3) | (1 << 12)
    banks = [selector_bank(int(rng.integers(0, 1 << 16)), random_slots(rng)),
             selector_bank(int(rng.integers(0, 1 << 16)), random_slots(rng),
                           lane_enable=0xFFFF & ~disabled)]
    run = await selector_run(dut, plan, banks[:1], crossings=30)
    await run.commit_next(banks[1])
    await run.crossings(plan.crossings - 30)
    await finish_and_check(run)

    crossings = selector_crossings(run)
    epochs = {run.release("main", n).epoch for n in crossings}
    assert len(crossings) > 60 and epochs == {1, 2}, f"{len(crossings)} crossings, epochs {epochs}"
    picked = sum(len(run.outcome(n, run.release("main", n).bank).selected[s])
                 for n in crossings for s in range(3))
    assert picked, "no candidate selected"

    # a disabled lane reads as zero and never degrades the crossing
    later = [n for n in crossings if run.release("main", n).epoch == 2]
    for crossing in later:
        rel = run.release("main", crossing)
        assert not rel.degraded and rel.lanes[3] == [0] * 8 and rel.lanes[12] == [0] * 8
    assert any(run.payloads(n)[3] != [0] * 8 for n in later)


@cocotb.test()
async def degraded_source_lane(dut):
    """A CRC error zeroes its lane and degrades the crossing, a sender's degraded bit keeps data."""
    seed = seed_of("test_selector", "degraded_source_lane")
    plan = random_plan(seed, crossings=60)
    crc_crossings, sender_crossings = (20, 26, 33), (23, 30)
    crc_lane, sender_lane = 6, 13

    def sources(rng_, crossing):
        words = maxima_words(rng_, 0, 600)
        if crossing in crc_crossings + sender_crossings:
            # the strongest photon and hadron of the crossing sit in the affected lane
            lane = crc_lane if crossing in crc_crossings else sender_lane
            words[lane][2] = 1000 | 5 << 10 | FLAG_PHOTON << 16
            words[lane][5] = 990 | 7 << 10 | FLAG_ELECTRON << 16
        return words

    kind = 1 << 9
    slots = [Slot(100, PHOTON, 4), Slot(100, ELECTRON, 2), Slot(100, HADRON, 4)]
    run = SelectorPath(dut, plan, [selector_bank(kind, slots)], sources)
    physical = plan.remap
    for crossing in crc_crossings:
        run.env.serializer.inject(physical[crc_lane], crossing, Fault.crc(word=3, bit=7))
    for crossing in sender_crossings:
        run.sender_degraded.add((physical[sender_lane], crossing))
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await finish_and_check(run)

    bank = run.bank()
    for crossing in crc_crossings + sender_crossings:
        rel = run.release("main", crossing)
        frame = run.frame(OUT_CAND, crossing)
        assert rel.epoch == 1 and rel.degraded and frame.degraded, f"crossing {crossing}"
        lanes = [entry.lane for slot in run.outcome(crossing, bank).selected for entry in slot]
        if crossing in crc_crossings:
            assert not rel.passed[crc_lane] and crc_lane not in lanes, f"crossing {crossing}"
        else:
            assert rel.passed[sender_lane] and sender_lane in lanes, f"crossing {crossing}"
    assert not run.release("main", 21).degraded
    assert run.counters[physical[crc_lane]][0] == len(crc_crossings)


@cocotb.test()
async def source_kind_per_lane(dut):
    """Each lane's SOURCE_KIND bit turns its maxima into hadrons, changed at two commits."""
    seed = seed_of("test_selector", "source_kind_per_lane")
    plan = random_plan(seed, crossings=110)

    def sources(rng_, crossing):
        # every input has a photon or electron flag, so the kind alone makes hadrons
        words = maxima_words(rng_, 1, 400)
        return [[word & ~(3 << 16) | int(rng_.integers(1, 4)) << 16 for word in lane]
                for lane in words]

    slots = [Slot(50, PHOTON, 4), Slot(50, ELECTRON, 4), Slot(50, HADRON, 4)]
    banks = [selector_bank(0x0000, slots), selector_bank(0xA5C3, slots),
             selector_bank(0xFFFF, slots)]
    run = SelectorPath(dut, plan, banks[:1], sources)
    await commit_in_turn(run, banks[1:], (30, 30))
    await finish_and_check(run)

    seen = {}
    for crossing in selector_crossings(run):
        rel = run.release("main", crossing)
        result = run.outcome(crossing, rel.bank)
        for entry in result.selected[2]:
            assert rel.bank.source_kind >> entry.lane & 1
        seen.setdefault(rel.epoch, set()).update(
            (s, len(result.selected[s]) > 0) for s in range(3))
    assert (2, False) in seen[1] and (0, False) in seen[3] and (1, False) in seen[3]
    assert {(0, True), (1, True), (2, True)} <= seen[2], f"slots filled per epoch {seen}"


@cocotb.test()
async def slot_commit_under_traffic(dut):
    """SEL_SLOT changed by commits under traffic: every crossing matches exactly one bank."""
    seed = seed_of("test_selector", "slot_commit_under_traffic")
    plan = random_plan(seed, crossings=120)
    kind = 0x0F0F
    first = [Slot(200, PHOTON, 4), Slot(200, ELECTRON, 4), Slot(200, HADRON, 4)]
    second = [Slot(500, ELECTRON, 2), Slot(50, HADRON, 3), Slot(600, PHOTON, 1)]
    banks = [selector_bank(kind, first), selector_bank(kind, second), selector_bank(kind, first)]
    run = SelectorPath(dut, plan, banks[:1], full_sources)
    await commit_in_turn(run, banks[1:], (25, 35))
    await finish_and_check(run)

    errors, differ = [], 0
    crossings = selector_crossings(run)
    for crossing in crossings:
        rel = run.release("main", crossing)
        seen = run.seen_payloads(crossing)
        results = {epoch: run.outcome(crossing, bank)
                   for epoch, bank in enumerate(run.banks, start=1)}
        matching = [epoch for epoch, result in results.items()
                    if (result.max_words, result.cand_words) == seen]
        differ += results[1].cand_words != results[2].cand_words
        if rel.epoch not in matching or any(
                results[epoch] != results[rel.epoch] for epoch in matching):
            errors.append(f"crossing {crossing} epoch {rel.epoch}: matches epochs {matching}")
    epochs = [run.release("main", n).epoch for n in crossings]
    assert not errors, "; ".join(errors[:4])
    assert epochs == sorted(epochs) and set(epochs) == {1, 2, 3}, f"epochs {epochs}"
    assert differ == len(crossings), "the two slot settings agree on some crossings"


@cocotb.test()
async def three_types_above_count(dut):
    """A hadron, a photon and an electron, each with more than COUNT inputs above MIN_ET."""
    plan = random_plan(seed_of("test_selector", "three_types_above_count"), crossings=50)

    kind = 0xC000
    slots = [Slot(300, HADRON, 3), Slot(300, PHOTON, 4), Slot(300, ELECTRON, 2)]
    groups = [list(range(112, 128)), list(range(48, 112)), list(range(0, 48))]

    def sources(rng_, crossing):
        # at most 300 everywhere, then more than COUNT inputs of each type above it
        words = maxima_words(rng_, 0, 301)
        for lane in range(selector.NUM_SOURCES):
            flags = FLAG_ELECTRON if lane < 6 else FLAG_PHOTON
            words[lane] = [word & 0xFFFF | flags << 16 for word in words[lane]]
        for slot, group in zip(slots, groups):
            above = slot.count + 1 + int(rng_.integers(0, 6))
            for index in rng_.choice(group, size=above, replace=False):
                lane, block = divmod(int(index), selector.NUM_BLOCKS)
                words[lane][block] = (words[lane][block] & ~0x3FF) | int(rng_.integers(301, 1024))
        return words

    run = SelectorPath(dut, plan, [selector_bank(kind, slots)], sources)
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await finish_and_check(run)

    crossings = selector_crossings(run)
    full = 0
    for crossing in crossings:
        result = run.outcome(crossing, run.bank())
        if all(result.eligible[s] > slots[s].count for s in range(3)):
            full += 1
            assert [len(picked) for picked in result.selected] == [3, 4, 2]
    assert full == len(crossings), f"{full} of {len(crossings)} crossings have every type full"


@cocotb.test()
async def no_dead_time(dut):
    """2,000 consecutive crossings with every input nonzero, every frame present and in order."""
    count = 2000
    seed = seed_of("test_selector", "no_dead_time")
    rng = np.random.default_rng(seed)
    plan = random_plan(seed, crossings=count + 20)
    kind = int(rng.integers(0, 1 << 16))
    banks = [selector_bank(kind, [Slot(400, PHOTON, 4), Slot(300, ELECTRON, 4),
                                  Slot(200, HADRON, 4)])]
    run = await selector_run(dut, plan, banks, full_sources)
    await finish_and_check(run)

    crossings = selector_crossings(run)
    assert len(crossings) >= count, f"only {len(crossings)} selector crossings"
    headers = [run.frame(OUT_MAXIMA, n).header_cycle for n in crossings]
    assert all(b - a == PHASES for a, b in zip(headers, headers[1:]))
    assert not any(run.release("main", n).degraded for n in crossings)

    # latency at the pins, less the alignment beyond the earliest release of the latest lane
    env, plan = run.env, run.plan
    headers = env.monitors[OUT_MAXIMA].by_bx()
    measured = set()
    for crossing in crossings:
        rel = run.release("main", crossing)
        sent = [env.serializer.sent[(plan.remap[lane], run.base + crossing)]
                for lane in SOURCE_LANES]
        last_word = max(item.cycle for item in sent) + frames.PAYLOAD_WORDS
        check = env.timeline.start(run.base + crossing + plan.delay.align) + plan.delay.phase
        alignment = check - (last_word + 1 + RX_VALID_LAT)
        measured.add(headers[rel.bx].cycle - last_word - alignment)
    assert len(measured) == 1 and max(measured) <= LATENCY_LIMIT, \
        f"latencies {sorted(measured)}, limit {LATENCY_LIMIT}"
    assert measured == {LATENCY_TOTAL}, f"latencies {sorted(measured)}"
    dut._log.info("%d consecutive selector crossings checked, latency %s cycles", len(crossings),
                  sorted(measured))


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic in selector mode: quiet output lanes, then a clean restart."""
    seeds = seeds_of("test_selector", "reset_under_traffic")
    rng = np.random.default_rng(seeds[0])
    plan = random_plan(seeds[0], crossings=30)
    run = await selector_run(dut, plan, [selector_bank(0x3003, random_slots(rng))], full_sources,
                             crossings=20)
    env = run.env
    assert run.pins[env.cycle - 1][5], "no output frame in flight"

    def outputs():
        return dut.out_valid.value.to_unsigned(), dut.out_data.value.to_unsigned()

    # rst_n low for four cycles in the middle of the frames, then two cycles of synchronization
    quiet = await pulse_reset(env, 4, outputs, after=3)
    assert all(sample == (0, 0) for sample in quiet), quiet

    after = SelectorPath(dut, random_plan(seeds[1], crossings=40),
                         [selector_bank(0xC0C0, random_slots(rng))], full_sources, env)
    await after.follow(run, reset=False)
    await after.sync()
    await after.crossings(after.plan.crossings)
    await finish_and_check(after)
    assert len(selector_crossings(after)) > 25


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "random_crossings",
    "degraded_source_lane",
    "source_kind_per_lane",
    "slot_commit_under_traffic",
    "three_types_above_count",
    "no_dead_time",
    "reset_under_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_selector(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

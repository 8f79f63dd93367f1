# ============================================================================
# test_failover.py : spare failover at the pins
# ============================================================================
import random
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, hcal, selector, showers
from model.chip import ChipModel, Commit, down_payload
from model.config import BankConfig
from model.frames import Frame, FrameType, Mode, OutLane
from model.lanepath import BCR_EFFECT, NUM_LANES, OUT_AFTER_CHECK, PHASES, expected_types
from tb.cases import seed_of
from tb.env import BCR_PHASE, Delay, model_inputs
from tb.pin_apb import PinTransfer
from tb.serializer import Fault
from test_lane_path import (RESET_SYNC, LanePath, Plan, at_cycle, delays_for, restart_skip,
                            schedule_starts)

SPARE          = 23
TARGET_COST    = 4
DEATH          = 16
CLEAR_OFFSET   = 4
NEAR_COMMIT    = 6
# On the fixed seeds every one of the 14 to 17 checked crossings after an HCAL
# commit shows ROUTE alone and the match LUT alone. The floor keeps two in hand
# for a crossing whose maxima meet no routed ECAL maximum.
SHOWN_AFTER    = 12


def used_lanes(mode: int) -> List[int]:
    return [lane for lane, kind in enumerate(expected_types(mode)) if kind is not None]


# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
@dataclass
class FailoverPlan(Plan):
    mode: int = Mode.ECAL
    spare: int = SPARE
    failover_en: int = 1
    spare_en: int = 1
    spare_idle: bool = False
    route: List[List] = field(default_factory=lambda: [[None] * 4 for _ in range(32)])
    hcal_lut: List[List[int]] = field(default_factory=lambda: [[0] * 128 for _ in range(4)])
    source_kind: int = 0
    sel_slots: List[tuple] = field(default_factory=lambda: [(0, 0, 0)] * 3)


def failover_plan(seed: int, mode: int = Mode.ECAL, align: Optional[int] = None,
                  **changes) -> FailoverPlan:
    """Used logical lanes on a shuffle of the physical lanes other than the spare."""
    rng = random.Random(seed)
    physical = [lane for lane in range(NUM_LANES) if lane != SPARE]
    rng.shuffle(physical)
    remap = physical + [SPARE]
    latencies = [rng.randrange(0, 30) for _ in range(NUM_LANES)]

    # the read delays must also cover the spare
    covering = [max(latency, latencies[SPARE]) for latency in latencies]
    phase = rng.randrange(PHASES)
    delay = delays_for(covering, remap, phase, slack=rng.randrange(2))
    if align is not None:
        assert delay.align <= align, delay
        delay = Delay(h_left=delay.h_left, h_down=delay.h_down, align=align, phase=phase)
    plan = FailoverPlan(seed=seed, crossings=50, latencies=latencies, remap=remap, delay=delay,
                        out_lane_id=rng.sample(range(32), 4), mode=mode,
                        pid_lut=[rng.randrange(4) for _ in range(256)])
    if mode == Mode.HCAL:
        plan.route, plan.hcal_lut = hcal_tables(np.random.default_rng(seed))
    for name, value in changes.items():
        setattr(plan, name, value)
    return plan


def hcal_tables(rng: np.random.Generator):
    """Every quadrant routed to four ECAL maxima, match LUT half full."""
    route = [[int(rng.integers(0, hcal.ECAL_MAXIMA)) for _ in range(hcal.SLOTS)]
             for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    lut = [[int(value) for value in rng.integers(0, 1 << 32, size=hcal.LUT_ROWS)]
           for _ in range(hcal.SLOTS)]
    return route, lut


def hcal_commit_tables(run: "HcalCommitRun", change: int) -> Dict[str, list]:
    """ROUTE and match LUT of a second HCAL bank committed at ``change``.

    Every route entry names another ECAL maximum than the first bank's, and
    every match LUT row holds other bits. The crossings around the commit must
    tell the two banks apart, and so must many crossings after it.
    """
    plan = run.plan
    rng = np.random.default_rng((plan.seed, 2))
    assert all(entry is not None for entries in plan.route for entry in entries)
    route = [[(entry + int(rng.integers(1, hcal.ECAL_MAXIMA))) % hcal.ECAL_MAXIMA
              for entry in entries] for entries in plan.route]
    lut = [[row ^ int(rng.integers(1, 1 << 32)) for row in rows] for rows in plan.hcal_lut]

    # images in the order the senders first take them
    for crossing in range(plan.pool):
        run.payloads(crossing)

    first = run.bank()
    second = replace(first, route=route, hcal_lut=lut)
    errors = same_under_both_banks(run, first, second, change)
    assert not errors, "\n".join(errors)
    run.second_lut = lut
    return {"route": route, "hcal_lut": lut}


def same_under_both_banks(run: "FailoverRun", first: BankConfig, second: BankConfig,
                          change: int) -> List[str]:
    """Crossings near the commit whose maxima would hide the other bank's HCAL tables.

    Every crossing must change under the other bank's ROUTE and match LUT
    together, and on each side of the commit some crossing under either one alone.
    After the commit, SHOWN_AFTER crossings must change under the first bank's
    ROUTE alone, and as many under its match LUT alone.
    """
    errors = []
    shown = {"ROUTE": set(), "match LUT": set()}
    for crossing in range(change - NEAR_COMMIT, change + NEAR_COMMIT):
        own, other = (first, second) if crossing < change else (second, first)
        lanes = run.ideal(crossing, own)
        words = cluster.crossing_result(lanes, own).max_words
        wrong = replace(own, route=other.route, hcal_lut=other.hcal_lut)
        if cluster.crossing_result(lanes, wrong).max_words == words:
            errors.append(f"crossing {crossing} reads the same under both banks")
        for name, alone in (("ROUTE", replace(own, route=other.route)),
                            ("match LUT", replace(own, hcal_lut=other.hcal_lut))):
            if cluster.crossing_result(lanes, alone).max_words != words:
                shown[name].add(crossing >= change)
    for name, sides in shown.items():
        for after, side in ((False, "before"), (True, "after")):
            if after not in sides:
                errors.append(f"no crossing {side} the commit shows the other bank's {name}")

    # the second bank's tables alone, in every checked crossing after the commit
    span = range(change, checked_range(run)[1])
    counts = {name: 0 for name in shown}
    for crossing in span:
        lanes = run.ideal(crossing, second)
        words = cluster.crossing_result(lanes, second).max_words
        for name, alone in (("ROUTE", replace(second, route=first.route)),
                            ("match LUT", replace(second, hcal_lut=first.hcal_lut))):
            if cluster.crossing_result(lanes, alone).max_words != words:
                counts[name] += 1
    run.dut._log.info(f"of {len(span)} crossings after the commit, {counts['ROUTE']} show "
                      f"ROUTE alone and {counts['match LUT']} the match LUT alone")
    for name, count in counts.items():
        if count < SHOWN_AFTER:
            errors.append(f"{count} crossings after the commit show the {name} alone")
    return errors


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class FailoverRun(LanePath):
    """One chip with a spare lane, the senders of dead lanes and moves to the spare."""

    def __init__(self, dut, plan: FailoverPlan, env=None):
        super().__init__(dut, plan, env)
        self.logical_of = {plan.remap[lane]: lane for lane in used_lanes(plan.mode)}
        self.dead: Dict[int, List[Tuple[int, int]]] = {}
        self.corrupt: List[Tuple[int, int, int]] = []
        self.moves: List[Tuple[int, int, int, int]] = []
        self.standby = {plan.spare} if plan.spare_idle else set()
        self.clears: List[int] = []
        self.commits: List[Tuple[int, int, BankConfig]] = []
        self.failover_counts: List[int] = []

        # HCAL match LUT held by the shadow and the active bank, zero after reset
        empty = [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]
        self.shadow_lut = empty
        self.active_lut = empty

    # ------------------------------------------------------------------------
    # Senders
    # ------------------------------------------------------------------------
    def kill(self, logical: int, first: int, last: int = 1 << 20):
        """The primary of ``logical`` sends nothing for crossings first to last - 1."""
        physical = self.plan.remap[logical]
        self.dead.setdefault(physical, []).append((first, last))

    def corrupt_crc(self, logical: int, first: int, last: int):
        """The primary of ``logical`` stays locked but fails every CRC, first to last - 1."""
        self.corrupt.append((self.plan.remap[logical], first, last))

    async def sync(self, phase: int = BCR_PHASE):
        await super().sync(phase)
        for physical, first, last in self.corrupt:
            for crossing in range(first, last):
                self.env.serializer.inject(physical, self.base + crossing, Fault.crc(word=4))

    def move(self, logical: int, first: int, last: int = 1 << 20,
             physical: Optional[int] = None):
        """The spare, or ``physical``, carries ``logical`` for crossings first to last - 1."""
        self.moves.append((first, last, logical, self.plan.spare if physical is None else physical))

    def silent(self, physical: int, crossing: int) -> bool:
        return any(first <= crossing < last for first, last in self.dead.get(physical, ()))

    def carried(self, physical: int, crossing: int) -> Optional[int]:
        for first, last, logical, lane in self.moves:
            if lane == physical and first <= crossing < last:
                return logical
        return None

    def payloads(self, crossing: int) -> List[List[int]]:
        mode = self.plan.mode
        if mode == Mode.ECAL:
            return super().payloads(crossing)
        key = crossing % self.plan.pool
        if key not in self.images:
            towers = showers.shower_image(self.rng)
            lanes = showers.crossing_payloads(towers)
            if mode == Mode.HCAL:
                for lane in range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES):
                    lanes[lane] = [int(word) for word in self.rng.integers(0, 1 << 18, size=8)]
            else:
                for lane in range(16):
                    lanes[lane] = [int(word) for word in self.rng.integers(0, 1 << 18, size=8)]
            self.images[key] = lanes
        return self.images[key]

    def frame(self, logical: int, crossing: int, bx: int) -> Frame:
        return Frame(bx=bx, lane_id=logical, ftype=expected_types(self.plan.mode)[logical],
                     payload=self.payloads(crossing)[logical])

    def source(self, lane: int, crossing: int, bx: int) -> Optional[Frame]:
        crossing -= self.base
        logical = self.carried(lane, crossing)
        if logical is not None:
            return self.frame(logical, crossing, bx)
        if lane in self.standby:
            return Frame(bx=bx, lane_id=lane, ftype=FrameType.IDLE)
        logical = self.logical_of.get(lane)
        if logical is None or self.silent(lane, crossing):
            return None
        return self.frame(logical, crossing, bx)

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    def bank(self) -> BankConfig:
        plan = self.plan
        bank = super().bank()
        bank.chip_mode = plan.mode
        bank.lane_enable = sum(1 << lane for lane in used_lanes(plan.mode))
        bank.failover_en = plan.failover_en
        bank.spare_lane = plan.spare
        bank.spare_en = plan.spare_en
        bank.source_kind = plan.source_kind
        bank.sel_slots = list(plan.sel_slots)
        bank.route = [list(entries) for entries in plan.route]
        bank.hcal_lut = [list(rows) for rows in plan.hcal_lut]
        return bank

    async def configure(self):
        await super().configure()
        env, plan = self.env, self.plan
        for lane in {plan.spare} | self.standby | {move[3] for move in self.moves}:
            env.serializer.setup(lane, lane_id=lane, latency=plan.latencies[lane], active=True)
        await self.write_bank(self.bank())

    async def write_bank(self, bank: BankConfig, previous: Optional[BankConfig] = None):
        """Mode, spare and HCAL tables of a bank into the shadow bank.

        The other banked registers are written only when ``previous`` is given, since the
        shadow bank still holds the reset values before the first commit. Every match LUT
        row that differs from what the shadow bank holds is written, and the bank is taken
        as committed before the next call.
        """
        env, regs = self.env, self.regs
        mode = (bank.chip_mode | bank.cluster3 << regs.BK_MODE_CLUSTER_3X3_SHIFT
                | bank.erase << regs.BK_MODE_ERASE_SHIFT
                | bank.polarity << regs.BK_MODE_MAGNET_POLARITY_SHIFT
                | bank.failover_en << regs.BK_MODE_FAILOVER_EN_SHIFT)
        await env.write(self.shadow(regs.BK_MODE), mode)
        await env.write(self.shadow(regs.BK_SPARE),
                        bank.spare_lane | bank.spare_en << regs.BK_SPARE_EN_SHIFT)
        if bank.chip_mode == Mode.SELECTOR:
            await env.write(self.shadow(regs.BK_SOURCE_KIND), bank.source_kind)
            for slot, (min_et, kind, count) in enumerate(bank.sel_slots):
                await env.write(self.shadow(regs.BK_SEL_SLOT0) + 4 * slot,
                                min_et << regs.BK_SEL_SLOT_MIN_ET_SHIFT
                                | kind << regs.BK_SEL_SLOT_TYPE_SHIFT
                                | count << regs.BK_SEL_SLOT_COUNT_SHIFT)
        if previous is not None:
            await env.write(self.shadow(regs.BK_LANE_ENABLE), bank.lane_enable)
            lane_ids = sum(value << (8 * index) for index, value in enumerate(bank.out_lane_id))
            await env.write(self.shadow(regs.BK_OUT_LANE_ID), lane_ids)
            for word in range(16):
                value = sum(bank.pid_lut[16 * word + entry] << (2 * entry) for entry in range(16))
                await env.write(self.shadow(regs.BK_PID_LUT0) + 4 * word, value)
            # the other bank still holds the reset remap
            for lane in range(NUM_LANES):
                await env.write(self.shadow(regs.BK_REMAP0) + 4 * lane, bank.remap[lane])
        held = self.shadow_lut
        if bank.chip_mode == Mode.HCAL:
            for index, entries in enumerate(bank.route):
                await env.write(self.shadow(regs.BK_ROUTE0) + 4 * index,
                                hcal.route_word(entries))
            for slot in range(hcal.SLOTS):
                for row in range(hcal.LUT_ROWS):
                    if held[slot][row] != bank.hcal_lut[slot][row]:
                        await env.write(hcal.lut_address(regs.HLUT_SHADOW_BASE, slot, row),
                                        bank.hcal_lut[slot][row])
            held = [list(rows) for rows in bank.hcal_lut]
        self.shadow_lut, self.active_lut = self.active_lut, held

    def schedule_cycle(self, crossing: int) -> int:
        """Environment cycle at offset 0 of the schedule crossing ``crossing``."""
        return self.bcr_cycles[0] + BCR_EFFECT + self.plan.delay.phase + PHASES * crossing

    async def failover_clear(self, crossing: int):
        """FAILOVER_CLEAR completing near offset CLEAR_OFFSET of a schedule crossing."""
        start = self.schedule_cycle(crossing) + CLEAR_OFFSET - 3
        await at_cycle(self.env, start)
        await self.env.write(self.regs.REG_CONTROL, 1 << self.regs.CONTROL_FAILOVER_CLEAR_SHIFT)
        done = self.env.cycle
        offset = (done - self.schedule_cycle(0)) % PHASES
        assert 2 <= offset <= 6, f"FAILOVER_CLEAR completed at schedule offset {offset}"
        self.clears.append(done)

    async def failover_clear_at(self, cycle: int):
        """FAILOVER_CLEAR driven by hand so that its second access cycle is ``cycle``."""
        regs = self.regs
        clear = PinTransfer(self.env, regs.REG_CONTROL, 1 << regs.CONTROL_FAILOVER_CLEAR_SHIFT)
        await at_cycle(self.env, cycle - 3)
        await clear.drive()
        seen = [done for done, _, _ in clear.completions]
        assert seen == [cycle], f"FAILOVER_CLEAR completed in cycle {seen}, not {cycle}"
        self.clears.append(cycle)

    async def commit(self, bank: BankConfig, crossing: int):
        """Program a second bank and arm it for ``crossing``."""
        env, regs, plan = self.env, self.regs, self.plan
        for _ in range(100):
            status = await env.read(regs.REG_STATUS)
            if status & (1 << regs.STATUS_SHADOW_FREE_SHIFT | 1 << regs.STATUS_ARMED_SHIFT) \
                    == 1 << regs.STATUS_SHADOW_FREE_SHIFT:
                break
            await env.cycles(PHASES)
        await self.write_bank(bank, self.bank())
        commit_bx = (plan.bcr_offset + crossing) % plan.orbit
        await env.write(regs.REG_COMMIT_BX, commit_bx)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        margin = self.schedule_cycle(crossing + plan.delay.h_left) - env.cycle - 2
        assert margin > 0, "second commit armed too late"
        self.dut._log.info(f"second commit armed {margin} cycles before its deadline")
        self.commits.append((env.cycle, commit_bx, bank))

    async def commit_after_sync(self, crossing: int, remap: Optional[Dict[int, int]] = None,
                                **fields) -> BankConfig:
        """Start, synchronize and commit a second bank for ``crossing``. Returns that bank.

        It is the first bank with the REMAP entries of ``remap`` (logical lane to
        physical lane) and the named fields replaced.
        """
        await self.start()
        await self.sync()
        second = self.bank()
        for logical, physical in (remap or {}).items():
            second.remap[logical] = physical
        for name, value in fields.items():
            setattr(second, name, value)
        await self.commit(second, crossing)
        return second

    async def finish(self):
        await super().finish()
        offset = self.regs.LANE_CNT_FAILOVER
        self.failover_counts = [await self.env.read(self.lane_address(lane, offset))
                                for lane in range(NUM_LANES)]

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        plan = self.plan

        # banks in arming order
        first_bx = (plan.bcr_offset + self.commit_crossing) % plan.orbit
        armed = sorted([(self.arm_cycle, first_bx, self.bank())] + self.commits,
                       key=lambda commit: commit[0])
        commits = [Commit(arm_cycle=self.model_cycle(arm), commit_bx=commit_bx)
                   for arm, commit_bx, _ in armed]
        banks = {0: BankConfig()}
        banks.update((count, bank) for count, (_, _, bank) in enumerate(armed, start=1))
        model = ChipModel(self.setup_config(), banks, commits)
        self.result = model.run(words, valid, bcr,
                                failover_clears=[self.model_cycle(c) for c in self.clears],
                                setup_writes=self.sync_setup_writes())
        return self.result

    def check(self):
        self.run_model()
        errors = self.compare() + self.check_counters()
        last = len(self.result.timeline.phase) - 1
        want = self.result.failover.counts(last)
        if want != self.failover_counts:
            errors.append(f"CNT_FAILOVER {self.failover_counts}, expected {want}")
        assert not errors, "\n".join(errors)
        self.dut._log.info(f"frames compared per output lane: {self.compared}, "
                           f"failovers {self.result.failover.events}")

    # ------------------------------------------------------------------------
    # Checks against the data as sent
    # ------------------------------------------------------------------------
    def ideal(self, crossing: int, bank: BankConfig) -> List[List[int]]:
        lanes = self.payloads(crossing)
        enabled = [lane for lane in used_lanes(bank.chip_mode) if bank.lane_enable >> lane & 1]
        return [list(lanes[lane]) if lane in enabled else [0] * 8 for lane in range(NUM_LANES)]

    def outcome(self, crossing: int):
        """Per output lane, (degraded, payload as sent) of ``crossing``, read at the pins."""
        rel = self.release("main", crossing)
        lanes = self.ideal(crossing, rel.bank)
        result = cluster.crossing_result(lanes, rel.bank)
        expected = {OutLane.MAXIMA: result.max_words, OutLane.HALO_LEFT: lanes[0],
                    OutLane.HALO_DOWN: down_payload(lanes)}
        seen = {}
        for lane, payload in expected.items():
            point = {OutLane.MAXIMA: "main", OutLane.HALO_LEFT: "left",
                     OutLane.HALO_DOWN: "down"}[lane]
            header = self.release(point, crossing).check_cycle + OUT_AFTER_CHECK[point]
            words, present = self.out_words(lane, header)
            parsed = frames.parse_frame(words)
            assert all(present) and parsed.ok, f"crossing {crossing} lane {lane}: no frame"
            seen[lane] = (bool(parsed.frame.degraded), parsed.frame.payload == list(payload))
        return seen

    def silent_errors(self, first: int, last: int) -> Tuple[List[str], List[int]]:
        """Frames that are neither degraded nor right, and the degraded maxima crossings."""
        errors, degraded = [], []
        for crossing in range(first, last):
            for lane, (flagged, right) in self.outcome(crossing).items():
                if not flagged and not right:
                    errors.append(f"crossing {crossing}: {OutLane(lane).name} frame wrong "
                                  "and not degraded")
                if lane == OutLane.MAXIMA and flagged:
                    degraded.append(crossing)
        return errors, degraded


# ----------------------------------------------------------------------------
# HCAL commit with a preloaded match LUT
# ----------------------------------------------------------------------------
class HcalCommitRun(FailoverRun):
    """HCAL mode whose second match LUT is written before the BCR."""

    def __init__(self, dut, plan: FailoverPlan, env=None):
        super().__init__(dut, plan, env)
        self.second_lut: Optional[List[List[int]]] = None

    async def start(self):
        await super().start()
        if self.second_lut is not None:
            await self.preload()

    async def preload(self):
        """Second match LUT into bank 0, with two commits on the timer from reset.

        Under traffic every row waits up to 11 cycles for its RAM, so the 512
        rows are written while no lookup runs. The first commit frees bank 0
        and the second hands it back, so the commits that follow land on the
        banks they always use.
        """
        env, regs = self.env, self.regs
        await self.commit_from_reset(self.bank())
        for slot in range(hcal.SLOTS):
            for row in range(hcal.LUT_ROWS):
                await env.write(hcal.lut_address(regs.HLUT_SHADOW_BASE, slot, row),
                                self.second_lut[slot][row])
        await self.commit_from_reset(replace(BankConfig(), hcal_lut=self.second_lut))
        self.shadow_lut = self.second_lut

    async def commit_from_reset(self, bank: BankConfig):
        """Commit three crossings on, then wait until the old bank is free."""
        env, regs = self.env, self.regs
        origin = self.last_reset() + 1 + RESET_SYNC
        commit_bx = ((env.cycle - origin) // PHASES + 3) % self.plan.orbit
        await env.write(regs.REG_COMMIT_BX, commit_bx)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        self.commits.append((env.cycle, commit_bx, bank))
        free = 1 << regs.STATUS_SHADOW_FREE_SHIFT
        while await env.read(regs.REG_STATUS) & (free | 1 << regs.STATUS_ARMED_SHIFT) != free:
            await env.cycles(PHASES)


async def finished(run: FailoverRun):
    await run.env.until(run.schedule_cycle(run.plan.crossings))
    await run.finish()
    run.check()


def checked_range(run: FailoverRun) -> Tuple[int, int]:
    return run.commit_crossing, run.plan.crossings - run.plan.delay.align - 2


# ----------------------------------------------------------------------------
# Failover of one lane
# ----------------------------------------------------------------------------
@cocotb.test()
async def link_dies_mid_run(dut):
    """Lane 0 dies and its sender moves one crossing later to a spare in hunt: target 4."""
    seed = seed_of("test_failover", "link_dies_mid_run")
    plan = failover_plan(seed, align=24, crossings=60)
    assert plan.delay.align - plan.delay.h_left >= 16, plan.delay
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH)
    run.move(0, DEATH + 1)
    await run.start()
    await run.sync()
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    dut._log.info(f"target 4: degraded maxima crossings {degraded}, {len(degraded)} in all")
    assert degraded and len(degraded) <= TARGET_COST, degraded
    assert all(DEATH <= n < DEATH + TARGET_COST for n in degraded), degraded

    # crossings still in the buffer when the left point switched keep their primary data
    for crossing in range(first, DEATH):
        rel = run.release("main", crossing)
        assert not rel.degraded and not rel.spare_used[0], crossing
    for point in ("left", "down", "main"):
        after = [n for n in range(DEATH + TARGET_COST, last)
                 if run.release(point, n).spare_used[0] and not run.release(point, n).degraded]
        assert after == list(range(DEATH + TARGET_COST, last)), point
    assert run.failover_counts[plan.remap[0]] == 1


@cocotb.test()
async def halo_and_preshower_lanes(dut):
    """Halo row, halo column and a preshower lane fail over in turn to a standby spare."""
    seed = seed_of("test_failover", "halo_and_preshower_lanes")
    plan = failover_plan(seed, crossings=80, spare_idle=True)
    run = FailoverRun(dut, plan)
    spans = [(16, 12), (17, 34), (20, 56)]
    bad = 6

    # the sender keeps the lane on the spare until the clear, which moves it back without loss
    back = bad + plan.delay.align + 2
    for index, (logical, first) in enumerate(spans):
        run.corrupt_crc(logical, first, first + bad)
        run.move(logical, first, first + back + 2 if index < len(spans) - 1 else 1 << 20)
    await run.start()
    await run.sync()
    clears = [first + back for _, first in spans[:-1]]
    for clear, (_, first) in zip(clears, spans[1:]):
        assert clear + 3 < first
        await run.failover_clear(clear)
    await finished(run)

    start, stop = checked_range(run)
    errors, degraded = run.silent_errors(start, stop)
    assert not errors, "\n".join(errors[:8])
    assert not degraded, degraded
    for logical, first in spans:
        users = ["main"] + (["down"] if logical == 17 else [])
        for point in ("left", "down", "main"):
            for crossing in range(first, first + bad):
                assert run.release(point, crossing).spare_used[logical] == (point in users), \
                    (logical, point, crossing)
    for clear, (logical, _) in zip(clears, spans):
        for point in ("left", "down", "main"):
            rel = run.release(point, clear + 1)
            assert not rel.spare_used[logical] and not rel.degraded, (logical, point)
    assert all(run.failover_counts[plan.remap[logical]] == 1 for logical, _ in spans)


@cocotb.test()
async def spare_disabled(dut):
    """FAILOVER_EN clear, then SPARE_EN clear: the lane stays zeroed and degraded."""
    previous = None
    seed = seed_of("test_failover", "spare_disabled")
    for index, changes in enumerate(({"failover_en": 0}, {"spare_en": 0})):
        plan = failover_plan(seed + index, crossings=36, **changes)
        run = FailoverRun(dut, plan, previous.env if previous else None)
        run.kill(5, DEATH)
        run.move(5, DEATH)
        await run.start_after(previous)
        previous = run
        await run.sync()
        await finished(run)

        first, last = checked_range(run)
        for crossing in range(DEATH, last):
            rel = run.release("main", crossing)
            assert rel.degraded and not rel.passed[5] and rel.lanes[5] == [0] * 8, crossing
        assert not any(run.failover_counts), run.failover_counts


@cocotb.test()
async def spare_also_fails(dut):
    """After a failover the spare dies too: the lane is zeroed and degraded, no way back."""
    seed = seed_of("test_failover", "spare_also_fails")
    plan = failover_plan(seed, crossings=44)
    run = FailoverRun(dut, plan)
    run.kill(9, DEATH, 30)
    run.move(9, DEATH, 26)
    await run.start()
    await run.sync()
    await finished(run)

    first, last = checked_range(run)
    errors, _ = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    assert run.release("main", 24).spare_used[9] and not run.release("main", 24).degraded
    for crossing in range(26, last):
        rel = run.release("main", crossing)
        assert rel.degraded and not rel.passed[9], crossing


@cocotb.test()
async def two_lanes_fail(dut):
    """Two lanes die, the spare carries one, then the other, which latches only after a clear."""
    seed = seed_of("test_failover", "two_lanes_fail")
    plan = failover_plan(seed, crossings=60)
    run = FailoverRun(dut, plan)
    switch = 30
    run.kill(3, DEATH)
    run.kill(11, DEATH)
    run.move(11, DEATH, switch)
    run.move(3, switch)
    await run.start()
    await run.sync()
    clear = switch + 6
    await run.failover_clear(clear)
    await finished(run)

    first, last = checked_range(run)
    errors, _ = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    for crossing in range(DEATH, last):
        rel = run.release("main", crossing)
        assert rel.degraded, crossing
        if DEATH + TARGET_COST <= crossing < switch:
            assert rel.passed[11] and rel.spare_used[11] and not rel.passed[3], crossing
        elif switch <= crossing < clear - plan.delay.align:
            assert not rel.passed[11] and rel.spare_used[11] and not rel.passed[3], crossing
        elif crossing > clear:
            assert rel.passed[3] and rel.spare_used[3] and not rel.passed[11], crossing
    assert run.failover_counts[plan.remap[11]] == 1
    assert run.failover_counts[plan.remap[3]] == 1


@cocotb.test()
async def clear_with_primary_healthy(dut):
    """FAILOVER_CLEAR after the primary recovers: every point reads the primary again."""
    seed = seed_of("test_failover", "clear_with_primary_healthy")
    plan = failover_plan(seed, crossings=60, align=12)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH, DEATH + 6)
    run.move(0, DEATH, 56)
    await run.start()
    await run.sync()
    clear = DEATH + 9 + plan.delay.align
    await run.failover_clear(clear)
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    assert not [n for n in degraded if n >= DEATH + TARGET_COST], degraded
    model_clear = run.model_cycle(run.clears[0])
    for point in ("left", "down", "main"):
        releases = [run.release(point, n) for n in range(DEATH + TARGET_COST, last)]
        before = [rel for rel in releases if rel.check_cycle < model_clear]
        after = [rel for rel in releases if rel.check_cycle > model_clear + PHASES]
        assert before and all(rel.spare_used[0] for rel in before), point
        assert after and not any(rel.spare_used[0] or rel.degraded for rel in after), point


@cocotb.test()
async def clear_meets_latch(dut):
    """FAILOVER_CLEAR in the main point's evaluation cycle that sets a latch: the latch stays."""
    seed = seed_of("test_failover", "clear_meets_latch")
    plan = failover_plan(seed, crossings=44, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH)
    run.move(0, DEATH)
    await run.start()
    await run.sync()
    evaluation = run.schedule_cycle(DEATH + plan.delay.align) + 1
    await run.failover_clear_at(evaluation)
    await finished(run)

    # the halo latches set before the clear are cleared and set again, the main one stays
    events = run.result.failover.events
    clear = run.model_cycle(evaluation)
    assert ("main", clear, 0, plan.remap[0]) in events, events
    for point in ("left", "down"):
        cycles = [cycle for name, cycle, _, _ in events if name == point]
        assert len(cycles) == 2 and cycles[0] < clear < cycles[1], (point, cycles)
    assert run.failover_counts[plan.remap[0]] == 1
    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors and not degraded, (errors[:4], degraded)


@cocotb.test()
async def bcr_error_while_latched(dut):
    """A BCR error while a lane reads the spare: 32 crossings flagged, the latch kept."""
    seed = seed_of("test_failover", "bcr_error_while_latched")
    plan = failover_plan(seed, crossings=100, spare_idle=True)
    run = FailoverRun(dut, plan)
    run.kill(3, DEATH)
    run.move(3, DEATH)
    await run.start()
    await run.sync()
    await run.restart_at(run.schedule_cycle(40) - plan.delay.phase + 7)
    await run.env.until(run.bcr_cycles[0] + PHASES * plan.crossings)
    await run.finish()

    # frames in flight when the timeline restarts may be cut short or moved
    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == 1
    error = timeline.bcr_errors[0]
    starts = schedule_starts(timeline, error)
    run.skip_windows.append(restart_skip(timeline, error))
    errors = run.compare() + run.check_counters()
    last = len(timeline.phase) - 1
    if run.result.failover.counts(last) != run.failover_counts:
        errors.append(f"CNT_FAILOVER {run.failover_counts}")
    assert not errors, "\n".join(errors)
    dut._log.info(f"frames compared per output lane: {run.compared}")

    releases = run.result.releases["main"]
    inside = [rel for rel in releases if starts[0] <= rel.check_cycle < starts[32]]
    after = [rel for rel in releases if starts[32] <= rel.check_cycle < starts[50]]
    assert len(inside) == 32 and all(rel.degraded for rel in inside)
    assert after and all(rel.spare_used[3] and not rel.degraded for rel in after)
    assert run.failover_counts[plan.remap[3]] == 1


@cocotb.test()
async def commit_in_failover_crossing(dut):
    """A commit fires at the crossing whose lane fails over."""
    seed = seed_of("test_failover", "commit_in_failover_crossing")
    plan = failover_plan(seed, crossings=50, spare_idle=True)
    run = FailoverRun(dut, plan)
    death = DEATH + 12
    run.kill(7, death)
    run.move(7, death)
    await run.start()
    await run.sync()
    second = run.bank()
    second.out_lane_id = [(value + 1) % 32 for value in second.out_lane_id]
    second.pid_lut = [(value + 1) % 4 for value in second.pid_lut]
    await run.commit(second, death)
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    # a spare locked on standby frames takes over in the commit crossing itself
    # the left halo point does not use lane 7, so it never reads it from the spare
    for point in ("left", "down", "main"):
        rel = run.release(point, death)
        assert rel.epoch == run.release(point, death - 1).epoch + 1, point
        assert rel.spare_used[7] == (point != "left") and not rel.degraded, point
    assert not degraded, degraded


@cocotb.test()
async def spare_changed_by_commit(dut):
    """HCAL mode: a commit names another spare while a lane is latched, which latches again."""
    seed = seed_of("test_failover", "spare_changed_by_commit")
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=64, spare_idle=True)
    run = HcalCommitRun(dut, plan)
    other = plan.remap[22]
    change = DEATH + 24
    tables = hcal_commit_tables(run, change)
    run.kill(5, DEATH)
    run.move(5, DEATH, change + 2)
    run.move(5, change - 2, physical=other)
    run.standby.add(other)
    await run.commit_after_sync(change, spare_lane=other, **tables)
    await finished(run)

    # the old spare stops after the commit, so reading it would degrade the crossings
    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    assert not degraded, degraded
    for crossing in (change - 1, change, last - 1):
        rel = run.release("main", crossing)
        assert rel.spare_used[5] and rel.passed[5], crossing
        assert rel.bank.spare_lane == (other if crossing >= change else SPARE), crossing
    # the commit drops the latch and the first crossing of the new epoch sets it again
    assert run.failover_counts[plan.remap[5]] == 2


@cocotb.test()
async def failover_hcal_mode(dut):
    """HCAL mode: an ECAL maxima lane fails over, with the match LUT programmed."""
    seed = seed_of("test_failover", "failover_hcal_mode")
    plan = failover_plan(seed, mode=Mode.HCAL, crossings=44)
    run = FailoverRun(dut, plan)
    run.kill(19, DEATH)
    run.move(19, DEATH)
    await run.start()
    await run.sync()
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    assert not errors, "\n".join(errors[:8])
    assert degraded and len(degraded) <= TARGET_COST, degraded
    added = sum(outcome.flags for n in range(DEATH + TARGET_COST, last)
                for outcome in cluster.crossing_result(run.release("main", n).lanes,
                                                       run.release("main", n).bank).combined)
    assert added, "no ECAL energy added after the failover"


@cocotb.test()
async def failover_selector_mode(dut):
    """Selector mode: a hadron source lane fails over and its candidates come back."""
    seed = seed_of("test_failover", "failover_selector_mode")
    plan = failover_plan(seed, mode=Mode.SELECTOR, crossings=44, source_kind=1 << 6,
                         sel_slots=[(20, 0, 4), (20, 1, 4), (0, 2, 4)])
    run = FailoverRun(dut, plan)
    run.kill(6, DEATH)
    run.move(6, DEATH + 1)
    await run.start()
    await run.sync()
    await finished(run)

    # lane 6 is the only hadron source, so the maxima lane shows every crossing it misses
    first, last = checked_range(run)
    degraded = []
    for crossing in range(first, last):
        rel = run.release("main", crossing)
        ideal = selector.crossing_result(run.ideal(crossing, rel.bank), rel.bank, rel.bx)
        header = rel.check_cycle + OUT_AFTER_CHECK["main"]
        for lane, payload in ((OutLane.MAXIMA, ideal.max_words),
                              (OutLane.CANDIDATES, ideal.cand_words)):
            words, _ = run.out_words(lane, header)
            parsed = frames.parse_frame(words)
            assert parsed.frame.ftype == FrameType.CANDIDATES, (crossing, lane)
            if parsed.frame.degraded:
                degraded.append(crossing)
            else:
                assert parsed.frame.payload == list(payload), (crossing, lane)
        if crossing >= DEATH + TARGET_COST:
            assert rel.passed[6] and rel.spare_used[6] and not rel.degraded, crossing
    dut._log.info(f"selector mode: degraded crossings {sorted(set(degraded))}")
    assert 0 < len(set(degraded)) <= TARGET_COST, degraded
    assert run.failover_counts[plan.remap[6]] == 1


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "link_dies_mid_run",
    "halo_and_preshower_lanes",
    "spare_disabled",
    "spare_also_fails",
    "two_lanes_fail",
    "clear_with_primary_healthy",
    "clear_meets_latch",
    "bcr_error_while_latched",
    "commit_in_failover_crossing",
    "spare_changed_by_commit",
    "failover_hcal_mode",
    "failover_selector_mode",
]
KNOWN = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_failover(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

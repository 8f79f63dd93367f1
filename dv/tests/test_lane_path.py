# ============================================================================
# test_lane_path.py : lane receivers, delay buffers and release at the pins
# ============================================================================
import random
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

import sim
from model import frames, showers
from model.chip import RESTART_FIRST, RESTART_HALO_LAST, RESTART_MAIN_LAST, ChipModel, Commit
from model.config import BankConfig, SetupConfig
from model.frames import Frame, Mode
from model.lanepath import (BCR_DISTURB, BCR_EFFECT, CHECK_OFFSET, NUM_LANES, PHASES,
                            RX_VALID_LAT, SetupWrite, consumed_lanes, counter_value,
                            expected_types, latency_register)
from tb.cases import seed_of, seeds_of
from tb.env import BCR_PHASE, Delay, Env, at_cycle, model_inputs
from tb.reset import pulse_reset
from tb.serializer import Fault

ECAL_LANES = [lane for lane, kind in enumerate(expected_types(Mode.ECAL)) if kind is not None]
DOWN_LANES = consumed_lanes("down", Mode.ECAL)
MAIN_TO_HEADER = 32
ID_VALUE = 0x45504330
CRC_POSITION = frames.FRAME_WORDS - 1
POOL = 37
SETTLE = 80
RESET_SYNC = 2
FIRST_WINDOW = BCR_DISTURB


# ----------------------------------------------------------------------------
# Run plan
# ----------------------------------------------------------------------------
@dataclass
class Plan:
    """Settings of one run. Latencies are per physical lane, in cycles."""

    seed: int
    crossings: int = 60
    orbit: int = 3564
    bcr_offset: int = 100
    delay: Delay = field(default_factory=Delay)
    latencies: List[int] = field(default_factory=lambda: [0] * NUM_LANES)
    remap: List[int] = field(default_factory=lambda: list(range(NUM_LANES)))
    out_lane_id: List[int] = field(default_factory=lambda: [1, 2, 3, 4])
    pid_lut: Optional[List[int]] = None
    pool: int = POOL
    stamp_rows: bool = False


def delays_for(latencies: Sequence[int], remap: Sequence[int], phase: int,
               slack: int = 0) -> Delay:
    """Smallest read delays that release every lane at every point, plus slack."""
    def need(lanes, check):
        worst = max(latencies[remap[lane]] for lane in lanes)
        return max(0, -(-(worst + CRC_POSITION + RX_VALID_LAT - check - phase) // PHASES))

    h_left = need([0], CHECK_OFFSET["left"]) + slack
    h_down = max(h_left, need(DOWN_LANES, CHECK_OFFSET["down"]) + slack)
    align = max(h_down + 1, need(ECAL_LANES, CHECK_OFFSET["main"]) + slack)
    return Delay(h_left=h_left, h_down=h_down, align=align, phase=phase)


def random_plan(seed: int, **changes) -> Plan:
    rng = random.Random(seed)
    physical = list(range(NUM_LANES))
    rng.shuffle(physical)
    remap = physical[:]
    latencies = [rng.randrange(0, 36) for _ in range(NUM_LANES)]
    phase = rng.randrange(PHASES)
    plan = Plan(seed=seed, latencies=latencies, remap=remap,
                delay=delays_for(latencies, remap, phase, slack=rng.randrange(3)),
                out_lane_id=rng.sample(range(32), 4),
                pid_lut=[rng.randrange(4) for _ in range(256)])
    for name, value in changes.items():
        setattr(plan, name, value)
    return plan


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class LanePath:
    """One chip in ECAL mode, its serializers and a record of its input pins."""

    def __init__(self, dut, plan: Plan, env: Optional[Env] = None):
        self.dut = dut
        self.plan = plan
        self.env = env or Env(dut, seed=plan.seed)
        self.regs = None
        self.base = 0
        self.images = {}
        self.rng = np.random.default_rng(plan.seed)
        self.logical_of = {plan.remap[lane]: lane for lane in ECAL_LANES}
        self.sender_degraded = set()
        self.pins = {}
        self.origin = None
        self.bcr_cycles = []
        self.first_bcr = None
        self.sync_offset = plan.bcr_offset
        self.sync_writes: List[tuple] = []
        self.arm_cycle = None
        self.commit_crossing = None
        self.result = None
        self.counters = {}
        self.status = {}
        self.skip_windows = []
        self.compared = {}

    # ------------------------------------------------------------------------
    # Payloads
    # ------------------------------------------------------------------------
    def payloads(self, crossing: int) -> List[List[int]]:
        key = crossing % self.plan.pool if not self.plan.stamp_rows else crossing
        if key not in self.images:
            towers = showers.shower_image(self.rng)
            if self.plan.stamp_rows:
                # row 0 names the crossing, so data left over from another crossing shows
                for column in range(showers.IMAGE_COLS):
                    towers[0, column] = 1 + (crossing * 7 + column) % 200
            preshower, bipad = showers.preshower_bits(self.rng, towers)
            self.images[key] = showers.crossing_payloads(towers, preshower, bipad)
        return self.images[key]

    def frame_type(self, logical: int) -> int:
        return expected_types(Mode.ECAL)[logical]

    def source(self, lane: int, crossing: int, bx: int) -> Optional[Frame]:
        logical = self.logical_of.get(lane)
        if logical is None:
            return None
        crossing -= self.base
        degraded = 1 if (lane, crossing) in self.sender_degraded else 0
        return Frame(bx=bx, lane_id=logical, ftype=self.frame_type(logical), degraded=degraded,
                     payload=self.payloads(crossing)[logical])

    # ------------------------------------------------------------------------
    # Pins
    # ------------------------------------------------------------------------
    def _sample(self, cycle: int):
        dut = self.dut
        self.pins[cycle] = (dut.phy_data.value.to_unsigned(), dut.phy_valid.value.to_unsigned(),
                            int(dut.bcr.value), int(dut.rst_n.value),
                            dut.out_data.value.to_unsigned(), dut.out_valid.value.to_unsigned())

    def model_cycle(self, cycle: int) -> int:
        return cycle - self.origin

    def env_cycle(self, cycle: int) -> int:
        return cycle + self.origin

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    async def start(self):
        env = self.env
        await env.start()
        env.add_sampler(self._sample)
        await env.reset()
        self.regs = env.regs
        await self.configure()

    async def follow(self, previous: "LanePath", reset: bool = True):
        """Start behind an earlier run on the same environment."""
        env = self.env
        env.serializer.stop()
        await env.cycles(SETTLE)
        if reset:
            await env.reset()
        self.regs, self.pins = previous.regs, previous.pins
        await self.configure()

    async def start_after(self, previous: Optional["LanePath"]):
        """Start afresh, or behind ``previous`` on its environment when there is one."""
        if previous is None:
            await self.start()
        else:
            await self.follow(previous)

    def lane_address(self, lane: int, offset: int) -> int:
        return self.regs.REG_LANE_BASE + self.regs.REG_LANE_STRIDE * lane + offset

    def shadow(self, offset: int) -> int:
        return self.regs.BANK_SHADOW_BASE + offset

    async def configure(self):
        """Setup registers and the shadow bank, before any traffic."""
        env, plan, regs = self.env, self.plan, self.regs
        await env.set_orbit(plan.orbit, plan.bcr_offset)
        await env.set_delay(plan.delay)
        for lane in range(NUM_LANES):
            logical = self.logical_of.get(lane)
            env.serializer.setup(lane, lane_id=logical if logical is not None else lane,
                                 latency=plan.latencies[lane], active=logical is not None)
            await env.write(self.lane_address(lane, regs.LANE_LATENCY),
                            latency_register(plan.latencies[lane]))
        env.serializer.set_source(self.source)

        bank = self.bank()
        await env.write(self.shadow(regs.BK_LANE_ENABLE), bank.lane_enable)
        await env.write(self.shadow(regs.BK_OUT_LANE_ID),
                        sum(value << (8 * index) for index, value in enumerate(plan.out_lane_id)))
        for lane in range(NUM_LANES):
            if plan.remap[lane] != lane:
                await env.write(self.shadow(regs.BK_REMAP0) + 4 * lane, plan.remap[lane])
        if plan.pid_lut is not None:
            for word in range(16):
                value = sum(plan.pid_lut[16 * word + entry] << (2 * entry) for entry in range(16))
                await env.write(self.shadow(regs.BK_PID_LUT0) + 4 * word, value)

    def bank(self) -> BankConfig:
        plan = self.plan
        bank = BankConfig(chip_mode=Mode.ECAL, out_lane_id=list(plan.out_lane_id),
                          remap=list(plan.remap))
        bank.lane_enable = sum(1 << lane for lane in ECAL_LANES)
        if plan.pid_lut is not None:
            bank.pid_lut = list(plan.pid_lut)
        return bank

    def setup_config(self) -> SetupConfig:
        plan = self.plan
        setup = SetupConfig(orbit_len=plan.orbit, bcr_offset=self.sync_offset,
                            h_left=plan.delay.h_left, h_down=plan.delay.h_down,
                            align=plan.delay.align, release_phase=plan.delay.phase)
        setup.lane_latency = list(plan.latencies)
        return setup

    async def sync(self, phase: int = BCR_PHASE):
        """BCR, serializers from the first crossing after its window, a commit a few crossings later.

        The BCR comes in ``phase`` of the timer as it runs from reset. In
        BCR_PHASE the restart moves the BX ID but not the phase. Every first BCR
        here moves the timeline, so the 32 schedule crossings that begin after it
        are degraded (section 5.1). The BCR therefore loads BCR_OFFSET less
        FIRST_WINDOW, BCR_OFFSET is written back after it, and the run counts its
        crossings from the first one after the window, which carries BX ID
        BCR_OFFSET. ``bcr_cycles[0]`` is the cycle a pulse would have had to
        start that crossing, and ``first_bcr`` the pulse.
        """
        env, plan, regs = self.env, self.plan, self.regs
        self.sync_offset = (plan.bcr_offset - FIRST_WINDOW) % plan.orbit
        await env.set_orbit(offset=self.sync_offset)
        origin = self.last_reset() + 1 + RESET_SYNC
        due = env.cycle + 3
        due += (origin + phase - due) % PHASES
        bcr = await self.bcr(due)
        self.first_bcr = bcr
        self.bcr_cycles[-1] = bcr + PHASES * FIRST_WINDOW

        # the bench timeline numbers the window's crossings below the first one sent
        timeline = env.timeline
        numbered, start, offset = timeline.segments[-1]
        timeline.segments = [(numbered - FIRST_WINDOW, start, offset)]
        timeline.segment_orbits = {numbered - FIRST_WINDOW: timeline.segment_orbits[numbered]}

        # BCR_OFFSET is sampled in the cycle after the pulse
        await env.cycles(2)
        await env.set_orbit(offset=plan.bcr_offset)
        self.sync_writes.append((env.cycle, plan.bcr_offset))
        self.base = numbered
        env.serializer.start(self.base)
        await at_cycle(env, self.bcr_cycles[-1])

        # the commit must be armed well before its crossing reaches the left point
        first = self.effect(0) + plan.delay.phase
        crossing = max(3, -(-(env.cycle + 24 - first) // PHASES) - plan.delay.h_left)
        self.commit_crossing = crossing
        await env.write(regs.REG_COMMIT_BX, (plan.bcr_offset + crossing) % plan.orbit)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        self.arm_cycle = env.cycle
        assert self.arm_cycle + 2 < first + PHASES * (crossing + plan.delay.h_left)

    async def crossings(self, count: int):
        await self.env.cycles(PHASES * count)

    async def bcr(self, cycle: Optional[int] = None) -> int:
        """BCR in ``cycle``, or in the next one."""
        if cycle is not None:
            await at_cycle(self.env, cycle - 1)
        driven = await self.env.bcr()
        assert cycle is None or driven == cycle, f"BCR in cycle {driven}, due {cycle}"
        self.dut._log.info(f"BCR in cycle {driven}, {self.env.cycle - self.last_reset()} "
                           "cycles after rst_n was last low")
        self.bcr_cycles.append(driven)
        return driven

    async def restart_at(self, cycle: int) -> int:
        """BCR whose restart acts in ``cycle``. Returns the cycle of the pulse."""
        return await self.bcr(cycle - BCR_EFFECT)

    def effect(self, index: int = -1) -> int:
        """Cycle in which the restart of a BCR acts."""
        return self.bcr_cycles[index] + BCR_EFFECT

    async def finish(self):
        """Stop the serializers, let every lane settle and read the counters and status."""
        env, regs = self.env, self.regs
        env.serializer.stop()
        await env.cycles(SETTLE)
        for lane in range(NUM_LANES):
            values = []
            for name in ("LANE_CNT_CRC", "LANE_CNT_BX", "LANE_CNT_LOCK_LOSS", "LANE_STATUS"):
                values.append(await env.read(self.lane_address(lane, getattr(regs, name))))
            self.counters[lane] = values
        self.status = {name: await env.read(getattr(regs, name))
                       for name in ("REG_STATUS", "REG_BCR_ERRORS", "REG_IRQ_STATUS")}
        await env.cycles(2)

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def last_reset(self, before: Optional[int] = None) -> int:
        """Last cycle with rst_n low."""
        return max(c for c, pins in self.pins.items()
                   if (before is None or c < before) and not pins[3])

    def find_origin(self) -> int:
        """First cycle whose inputs the block takes after the last reset before the BCR."""
        return self.last_reset(self.bcr_cycles[0]) + 1 + RESET_SYNC

    def sync_setup_writes(self) -> List[SetupWrite]:
        """BCR_OFFSET written back after the first BCR, in model cycles."""
        return [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                for cycle, value in self.sync_writes]

    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        commit = Commit(arm_cycle=self.model_cycle(self.arm_cycle),
                        commit_bx=(self.plan.bcr_offset + self.commit_crossing) % self.plan.orbit)
        model = ChipModel(self.setup_config(), {0: BankConfig(), 1: self.bank()}, [commit])
        self.result = model.run(words, valid, bcr, setup_writes=self.sync_setup_writes())
        return self.result

    def schedule_start(self, crossing: int, bcr_index: int = 0) -> int:
        """Model cycle at offset 0 of the schedule crossing named by ``crossing``."""
        bcr = self.model_cycle(self.bcr_cycles[bcr_index])
        return bcr + BCR_EFFECT + self.plan.delay.phase + PHASES * crossing

    def release(self, point: str, crossing: int):
        """Model release of ``crossing`` (counted from the first BCR) at a read point."""
        delay = {"main": self.plan.delay.align, "left": self.plan.delay.h_left,
                 "down": self.plan.delay.h_down}[point]
        check = self.schedule_start(crossing + delay) + CHECK_OFFSET[point]
        for rel in self.result.releases[point]:
            if rel.check_cycle == check:
                return rel
        raise KeyError(f"no {point} release of crossing {crossing}")

    # ------------------------------------------------------------------------
    # Comparison
    # ------------------------------------------------------------------------
    def compare(self, since: Optional[int] = None) -> List[str]:
        """Every output word from the first schedule crossing after the first BCR.

        ``since`` moves the start to an earlier model cycle of the first
        check. The words are taken from the pins, so a frame is compared
        whatever happens around it.
        """
        result = self.result
        start = self.schedule_start(0) if since is None else since
        end = len(result.timeline.phase) - frames.FRAME_WORDS
        errors = []

        for lane in range(len(result.frames)):
            expected = [f for f in result.frames[lane]
                        if f.release.check_cycle >= start and f.header_cycle <= end
                        and not self._skipped(f.header_cycle)]
            if not expected:
                errors.append(f"lane {lane}: no frame expected")
                continue
            problems = []
            for frame in expected:
                seen, present = self.out_words(lane, frame.header_cycle)
                if not all(present):
                    problems.append(f"cycle {self.env_cycle(frame.header_cycle)} (BX {frame.bx}): "
                                    f"out_valid {present}")
                elif seen != frame.words:
                    problems.append(self._diff(frame, seen))
            if problems:
                errors.append(f"lane {lane}: {len(problems)} problems in {len(expected)} frames: "
                              + "; ".join(problems[:3]))
            self.compared[lane] = len(expected)
        return errors

    def out_words(self, lane: int, header_cycle: int):
        """Output words and valid bits of one lane from a header cycle on."""
        words, present = [], []
        for index in range(frames.FRAME_WORDS):
            pins = self.pins[self.env_cycle(header_cycle + index)]
            words.append((pins[4] >> (32 * lane)) & frames.WORD_MASK)
            present.append((pins[5] >> lane) & 1)
        return words, present

    def _skipped(self, header_cycle: int) -> bool:
        return any(begin <= header_cycle < end for begin, end in self.skip_windows)

    def _diff(self, frame, seen) -> str:
        want, got = frames.parse_frame(frame.words), frames.parse_frame(seen)
        fields = []
        for name in ("bx", "lane_id", "ftype", "degraded", "epoch"):
            if getattr(want.frame, name) != getattr(got.frame, name):
                fields.append(f"{name} {getattr(got.frame, name)} not {getattr(want.frame, name)}")
        pairs = zip(want.frame.payload, got.frame.payload)
        words = [index + 1 for index, (a, b) in enumerate(pairs) if a != b]
        if words:
            fields.append(f"payload words {words} differ")
        if not got.ok:
            fields += got.errors
        return (f"cycle {self.env_cycle(frame.header_cycle)} BX {frame.bx}: "
                + ", ".join(fields or ["CRC word differs"]))

    def check_counters(self) -> List[str]:
        """Lane counters and sync state read after the traffic stopped."""
        errors = []
        last = len(self.result.timeline.phase) - 1
        for lane, (crc, bx, lock, status) in self.counters.items():
            trace = self.result.traces[lane]
            want = (counter_value(trace.crc_events, [], last),
                    counter_value(trace.bx_events, [], last),
                    counter_value(trace.lock_events, [], last), trace.state[last])
            seen = (crc, bx, lock, status & 0x3)
            if want != seen:
                errors.append(f"physical lane {lane}: CRC, BX, lock loss, sync {seen} "
                              f"expected {want}")

        regs, status = self.regs, self.status
        bcr_errors = len(self.result.timeline.bcr_errors)
        lock_losses = any(trace.lock_events for trace in self.result.traces)
        irq = status["REG_IRQ_STATUS"]
        seen = (status["REG_BCR_ERRORS"], (irq >> regs.IRQ_STATUS_BCR_ERROR_SHIFT) & 1,
                (irq >> regs.IRQ_STATUS_LOCK_LOSS_SHIFT) & 1,
                (status["REG_STATUS"] >> regs.STATUS_BX_SYNCED_SHIFT) & 1)
        want = (bcr_errors, int(bcr_errors > 0), int(lock_losses), 1)
        if seen != want:
            errors.append(f"BCR_ERRORS, IRQ BCR_ERROR, IRQ LOCK_LOSS, BX_SYNCED {seen} "
                          f"expected {want}")
        return errors

    def check(self):
        self.run_model()
        errors = self.compare() + self.check_counters()
        assert not errors, "\n".join(errors)
        self.dut._log.info(f"frames compared per output lane: {self.compared}")


def restart_flags(run: LanePath, jumps) -> List[str]:
    """Whole frames whose header leaves in a restart window carry the degraded bit.

    Section 5.1: after a BCR in cycle t that moves the timeline, maxima and
    candidate headers in t + 5 to t + 34 and halo headers in t + 5 to t + 16.
    """
    errors, seen = [], 0
    for jump in jumps:
        for lane in range(frames.NUM_OUT_LANES):
            last = jump + (RESTART_HALO_LAST if lane in (1, 2) else RESTART_MAIN_LAST)
            for header in range(jump + RESTART_FIRST, last + 1):
                words, present = run.out_words(lane, header)
                if not all(present):
                    continue
                parsed = frames.parse_frame(words)
                if not parsed.ok or parsed.frame.ftype == frames.FrameType.IDLE:
                    continue
                seen += 1
                if not parsed.frame.degraded:
                    errors.append(f"lane {lane}: frame with header in cycle "
                                  f"{run.env_cycle(header)}, {header - jump} cycles after a "
                                  f"timeline restart, is not degraded")
    if not seen:
        errors.append("no whole frame left inside a restart window")
    return errors


def schedule_starts(timeline, pulse: int) -> List[int]:
    """Offset-0 cycles from the restart of the BCR in ``pulse`` on."""
    return [t for t in range(pulse + BCR_EFFECT, len(timeline.offset)) if timeline.offset[t] == 0]


def restart_skip(timeline, pulse: int) -> tuple:
    """Header cycles that the restart of the BCR in ``pulse`` may cut or move.

    They run from the first frame in flight when the restart acts to the
    first maxima header of a crossing read after it.
    """
    effect = pulse + BCR_EFFECT
    return effect - frames.FRAME_WORDS, schedule_starts(timeline, pulse)[0] + MAIN_TO_HEADER


async def clean_run(dut, plan: Plan) -> LanePath:
    run = LanePath(dut, plan)
    await run.start()
    await run.sync()
    return run


def degraded_crossings(run: LanePath, point: str, first: int, last: int) -> List[int]:
    return [n for n in range(first, last) if run.release(point, n).degraded]


# ----------------------------------------------------------------------------
# Clean traffic
# ----------------------------------------------------------------------------
@cocotb.test()
async def clean_traffic(dut):
    """Random skews, phases and remap: every crossing after the commit is clean."""
    plan = random_plan(seed_of("test_lane_path", "clean_traffic"))
    await clean_check(dut, plan)


@cocotb.test()
async def first_bcr_mid_crossing(dut):
    """The first BCR restarts the timer in whatever phase it arrives."""
    previous = None
    for phase in [phase for phase in range(PHASES) if phase != BCR_PHASE]:
        plan = random_plan(seed_of("test_lane_path", "first_bcr_mid_crossing") + phase,
                           crossings=20)
        plan.delay = Delay(h_left=0, h_down=0, align=31, phase=9)
        plan.latencies = [12] * NUM_LANES
        run = LanePath(dut, plan, previous.env if previous else None)
        await run.start_after(previous)
        previous = run
        await run.sync(phase=phase)
        await run.crossings(plan.crossings)
        await run.finish()
        run.check()


@cocotb.test()
async def clean_traffic_minimum_delays(dut):
    """The smallest read delays that still release every lane at every point."""
    plan = random_plan(seed_of("test_lane_path", "clean_traffic_minimum_delays"))
    plan.delay = delays_for(plan.latencies, plan.remap, plan.delay.phase)
    await clean_check(dut, plan)


async def clean_check(dut, plan: Plan):
    run = await clean_run(dut, plan)
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    first, last = run.commit_crossing, plan.crossings - 4
    for point in CHECK_OFFSET:
        assert not degraded_crossings(run, point, first, last), point
    assert all(run.release("main", n).passed[lane] for n in range(first, last)
               for lane in ECAL_LANES)


# ----------------------------------------------------------------------------
# Errors on the lanes
# ----------------------------------------------------------------------------
@cocotb.test()
async def lane_errors(dut):
    """CRC, valid, lane ID, type and sender errors zero their lane and degrade the crossing."""
    seed = seed_of("test_lane_path", "lane_errors")
    plan = random_plan(seed, crossings=70)
    run = LanePath(dut, plan)
    rng = random.Random(seed)
    physical = plan.remap
    faults = [
        (physical[0], 10, Fault.crc(word=3, bit=5)),
        (physical[5], 12, Fault.crc(word=9, bit=0)),
        (physical[17], 14, Fault.crc(word=8, bit=31)),
        (physical[19], 16, Fault.drop_valid(4)),
        (physical[9], 18, Fault.drop_valid(9)),
        (physical[16], 20, Fault.lane_id(15)),
        (physical[3], 22, Fault.ftype(frames.FrameType.HALO_COL)),
        (physical[12], 24, Fault.crc(word=1, bit=rng.randrange(32))),
        (physical[22], 26, Fault.crc(word=6, bit=rng.randrange(32))),
    ]
    for lane, crossing, fault in faults:
        run.env.serializer.inject(lane, crossing, fault)
    run.sender_degraded.add((physical[2], 28))
    # a degraded corner relayed to the chip below must keep its flag
    run.sender_degraded.add((physical[17], 30))
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    for lane, crossing, _ in faults:
        logical = run.logical_of[lane]
        rel = run.release("main", crossing)
        assert rel.degraded and not rel.passed[logical], f"lane {logical} crossing {crossing}"
        for point, consumed in (("left", [0]), ("down", DOWN_LANES)):
            if logical in consumed:
                assert run.release(point, crossing).degraded
    rel = run.release("main", 28)
    assert rel.degraded and rel.passed[2]
    assert not run.release("main", 29).degraded
    crc_lanes = {lane for lane, _, fault in faults if fault.kind in ("crc", "drop_valid")}
    for lane in crc_lanes:
        assert run.counters[lane][0] == 1


@cocotb.test()
async def lane_realignment(dut):
    """Lock loss and relock of a tower lane and a halo lane, and three misses that keep lock."""
    plan = random_plan(seed_of("test_lane_path", "lane_realignment"), crossings=60)
    run = LanePath(dut, plan)
    tower, halo = plan.remap[6], plan.remap[17]
    for crossing in range(12, 18):
        run.env.serializer.inject(tower, crossing, Fault.garbage())
    for crossing in range(20, 25):
        run.env.serializer.inject(halo, crossing, Fault.silence())
    for crossing in (30, 31, 32):
        run.env.serializer.inject(tower, crossing, Fault.marker(0x58))
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    # silence from 12: misses 12 to 15, the lane writes again from the third good frame
    for crossing in range(12, 20):
        rel = run.release("main", crossing)
        assert rel.degraded and not rel.passed[6], f"crossing {crossing}"
    assert run.release("main", 20).passed[6]
    for crossing in range(20, 27):
        assert not run.release("main", crossing).passed[17]
        assert run.release("down", crossing).degraded
    for crossing in (30, 31, 32):
        assert not run.release("main", crossing).passed[6]
    assert run.release("main", 33).passed[6]
    assert run.counters[tower][2] == 2 and run.counters[halo][2] == 2


@cocotb.test()
async def bx_mismatch(dut):
    """A lane one BX ahead is never used, a lane whose latency moves is dropped while it differs."""
    plan = random_plan(seed_of("test_lane_path", "bx_mismatch"), crossings=60)
    run = LanePath(dut, plan)
    ahead, moved = plan.remap[4], plan.remap[20]
    await run.start()
    for crossing in range(0, plan.crossings + 10):
        run.env.serializer.inject(ahead, crossing, Fault.bx(delta=1))
    run.env.serializer.set_latency(moved, plan.latencies[moved] + PHASES, 20)
    run.env.serializer.set_latency(moved, plan.latencies[moved], 35)
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    first = run.commit_crossing
    for crossing in range(first, plan.crossings - 4):
        rel = run.release("main", crossing)
        assert rel.degraded and not rel.passed[4]
        assert rel.passed[20] == (not 20 <= crossing < 35)
    assert run.counters[ahead][1] >= plan.crossings - 4


# ----------------------------------------------------------------------------
# Window and check-cycle boundaries
# ----------------------------------------------------------------------------
def boundary_plan(seed: int, delay: Delay, latencies: Dict[int, int], base: int) -> Plan:
    """Physical lane l carries logical lane l, every lane at ``base`` unless listed."""
    lanes = [base] * NUM_LANES
    for lane, latency in latencies.items():
        lanes[lane] = latency
    rng = random.Random(seed)
    return Plan(seed=seed, crossings=45, delay=delay, latencies=lanes,
                pid_lut=[rng.randrange(4) for _ in range(256)])


def late_by(delay: Delay, point: str, margin: int) -> int:
    """Latency that puts the CRC word ``margin`` cycles before a point's check."""
    reads = {"main": delay.align, "left": delay.h_left, "down": delay.h_down}[point]
    return PHASES * reads + delay.phase + CHECK_OFFSET[point] - CRC_POSITION - margin


@cocotb.test()
async def check_cycle_boundaries(dut):
    """A CRC word five cycles before a check is released, four cycles before is not."""
    delay = Delay(h_left=2, h_down=2, align=4, phase=6)
    latencies = {
        0: late_by(delay, "left", RX_VALID_LAT),
        1: late_by(delay, "down", RX_VALID_LAT),
        2: late_by(delay, "down", RX_VALID_LAT - 1),
        5: late_by(delay, "main", RX_VALID_LAT),
        18: late_by(delay, "main", RX_VALID_LAT - 1),
    }
    seeds = seeds_of("test_lane_path", "check_cycle_boundaries")
    plan = boundary_plan(seeds[0], delay, latencies, base=3)
    run = await clean_run(dut, plan)
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    for crossing in range(run.commit_crossing, plan.crossings - 6):
        left, down, main = (run.release(point, crossing) for point in ("left", "down", "main"))
        assert left.passed[0] and not left.degraded
        assert down.passed[1] and not down.passed[2] and down.degraded
        assert main.passed[5] and not main.passed[18] and main.degraded

    # the same lanes against the left point moved by one cycle
    delay = Delay(h_left=2, h_down=3, align=5, phase=6)
    plan = boundary_plan(seeds[1], delay, {0: late_by(delay, "left", RX_VALID_LAT - 1)}, base=3)
    run = await clean_run(dut, plan)
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()
    for crossing in range(run.commit_crossing, plan.crossings - 6):
        assert run.release("left", crossing).degraded
        assert not run.release("main", crossing).degraded


@cocotb.test()
async def window_distances(dut):
    """Distance 32 is refused, 31 is released, 1 is accepted too late and 0 is refused."""
    # early frames: the largest delay with the release phase late in the crossing
    seeds = seeds_of("test_lane_path", "window_distances")
    delay = Delay(h_left=0, h_down=0, align=31, phase=9)
    plan = boundary_plan(seeds[0], delay, {3: 0, 7: 7}, base=12)
    plan.crossings = 70
    run = await clean_run(dut, plan)
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()
    frames_3 = [f for f in run.result.traces[3].frames if f.latency_ok]
    frames_7 = [f for f in run.result.traces[7].frames if f.latency_ok]
    assert frames_3 and all(f.distance == 32 and not f.accepted for f in frames_3)
    assert frames_7 and all(f.distance == 31 and f.accepted for f in frames_7)
    for crossing in range(run.commit_crossing, plan.crossings - 34):
        rel = run.release("main", crossing)
        assert not rel.passed[3] and rel.passed[7] and rel.degraded

    # late frames: a short delay, so that slow lanes reach distances 1 and 0
    delay = Delay(h_left=0, h_down=1, align=2, phase=0)
    plan = boundary_plan(seeds[1], delay, {4: 8, 8: 18}, base=2)
    run = await clean_run(dut, plan)
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()
    frames_4 = [f for f in run.result.traces[4].frames if f.latency_ok]
    frames_8 = [f for f in run.result.traces[8].frames if f.latency_ok]
    assert frames_4 and all(f.distance == 1 and f.accepted for f in frames_4)
    assert frames_8 and all(f.distance == 0 and not f.accepted for f in frames_8)
    assert run.counters[4][1] == 0 and run.counters[8][1] > 0
    for crossing in range(run.commit_crossing, plan.crossings - 4):
        rel = run.release("main", crossing)
        assert not rel.passed[4] and not rel.passed[8] and rel.degraded


@cocotb.test()
async def header_points_at_pending_slot(dut):
    """A header whose flipped BX bits name a crossing still in the buffer changes nothing else."""
    plan = random_plan(seed_of("test_lane_path", "header_points_at_pending_slot"), crossings=50,
                       bcr_offset=100)
    plan.delay = Delay(h_left=plan.delay.h_left, h_down=plan.delay.h_down,
                       align=max(plan.delay.align, 12), phase=plan.delay.phase)
    run = LanePath(dut, plan)
    lane = plan.remap[7]

    def bx(crossing):
        return (plan.bcr_offset + crossing) % plan.orbit

    # one bit flipped with the CRC left failing, two bits flipped and the CRC made good,
    # and a bit that sends the BX far outside the window
    flips = {21: (0x001, False), 27: (0x003, True), 30: (0x100, True)}
    assert bx(21) ^ 0x001 == bx(20) and bx(27) ^ 0x003 == bx(24)
    for crossing, (mask, fix) in flips.items():
        run.env.serializer.inject(lane, crossing, Fault.bx(value=bx(crossing) ^ mask, fix_crc=fix))
    await run.start()
    await run.sync()
    await run.crossings(plan.crossings)
    await run.finish()
    run.check()

    for crossing in flips:
        rel = run.release("main", crossing)
        assert rel.degraded and not rel.passed[7]
    for crossing in (20, 22, 24, 26, 28, 29, 31):
        assert not run.release("main", crossing).degraded
    assert run.counters[lane][:2] == [1, 3]


# ----------------------------------------------------------------------------
# Orbits and BCR
# ----------------------------------------------------------------------------
async def periodic_bcr(run: LanePath, orbits: int):
    """A correct BCR once per orbit, acting at phase 0 of BX ID BCR_OFFSET."""
    first = run.effect(0)
    for orbit in range(1, orbits + 1):
        await run.restart_at(first + PHASES * run.plan.orbit * orbit)


def with_align(plan: Plan, align: int) -> Plan:
    """Smallest halo delays for the plan's lanes and a fixed ALIGN."""
    delay = delays_for(plan.latencies, plan.remap, plan.delay.phase)
    assert delay.align <= align and delay.h_down < align, delay
    plan.delay = Delay(h_left=delay.h_left, h_down=delay.h_down, align=align,
                       phase=plan.delay.phase)
    return plan


@cocotb.test()
async def long_orbit_wraps(dut):
    """Orbit 3564 with ALIGN 14 over three orbit wraps, with a correct BCR every orbit."""
    seed = seed_of("test_lane_path", "long_orbit_wraps")
    plan = random_plan(seed, orbit=3564, bcr_offset=3550)
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    with_align(plan, 14)
    wraps = 3
    plan.crossings = 14 + plan.orbit * (wraps - 1) + 40
    run = await clean_run(dut, plan)
    await periodic_bcr(run, wraps - 1)
    await run.env.until(run.bcr_cycles[0] + PHASES * plan.crossings)
    await run.finish()
    run.check()

    assert not run.result.timeline.bcr_errors
    for point in CHECK_OFFSET:
        assert not degraded_crossings(run, point, run.commit_crossing, plan.crossings - 20)


@cocotb.test()
async def short_orbit(dut):
    """Orbit 100 at ALIGN 7 over four orbits."""
    plan = random_plan(seed_of("test_lane_path", "short_orbit"), orbit=100, bcr_offset=90)
    plan.latencies = [min(latency, 40) for latency in plan.latencies]
    with_align(plan, 7)
    plan.crossings = 420
    run = await clean_run(dut, plan)
    await periodic_bcr(run, 4)
    await run.env.until(run.bcr_cycles[0] + PHASES * plan.crossings)
    await run.finish()
    run.check()

    assert not run.result.timeline.bcr_errors
    for point in CHECK_OFFSET:
        assert not degraded_crossings(run, point, run.commit_crossing, plan.crossings - 10)


@cocotb.test()
async def bcr_errors(dut):
    """A BCR in the wrong phase and one with the wrong BX each degrade 32 schedule crossings."""
    seed = seed_of("test_lane_path", "bcr_errors")
    plan = random_plan(seed, orbit=64, bcr_offset=5)
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    with_align(plan, 6)
    plan.crossings = 160
    run = await clean_run(dut, plan)
    env = run.env

    # acting in phase 7 of crossing 20, then at the start of a crossing whose BX ID is not
    # BCR_OFFSET
    await run.restart_at(run.effect(0) + PHASES * 20 + 7)
    await run.restart_at(run.effect(1) + PHASES * 51)
    await env.until(run.bcr_cycles[0] + PHASES * plan.crossings)
    await run.finish()

    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == 2
    for error in timeline.bcr_errors:
        # frames in flight when the timeline restarts may be cut short or moved
        run.skip_windows.append(restart_skip(timeline, error))
    errors = run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    assert not errors, "\n".join(errors)

    for error in timeline.bcr_errors:
        starts = schedule_starts(timeline, error)
        for point, releases in run.result.releases.items():
            inside = [rel for rel in releases if starts[0] <= rel.check_cycle < starts[32]]
            assert len(inside) == 32 and all(rel.degraded for rel in inside), point
        after = [rel for rel in run.result.releases["main"]
                 if starts[32] <= rel.check_cycle < starts[40]]
        assert after and not any(rel.degraded for rel in after)


@cocotb.test()
async def restart_window_phases(dut):
    """A timeline-moving BCR in each phase flags every frame of its restart window.

    With RELEASE_PHASE 9 a BCR in phase 7 keeps the schedule offset running,
    so the halo frames of the crossing in flight leave up to 16 cycles after it.
    """
    seed = seed_of("test_lane_path", "restart_window_phases")
    plan = random_plan(seed, orbit=64, bcr_offset=5)
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    plan.delay = delays_for(plan.latencies, plan.remap, PHASES - 1)
    with_align(plan, 6)
    spacing = 36
    plan.crossings = 20 + PHASES * spacing + 20
    run = await clean_run(dut, plan)
    env = run.env

    for phase in range(PHASES):
        await run.bcr(run.effect() + PHASES * spacing + phase)
    await env.until(run.bcr_cycles[-1] + PHASES * 20)
    await run.finish()

    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == PHASES
    for error in timeline.bcr_errors:
        run.skip_windows.append(restart_skip(timeline, error))
    errors = run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    assert not errors, "\n".join(errors)

    # a whole halo frame at the last cycle of its window, 16 cycles after the BCR
    def halo_at(header: int) -> bool:
        for lane in (frames.OutLane.HALO_DOWN, frames.OutLane.HALO_LEFT):
            words, present = run.out_words(int(lane), header)
            parsed = frames.parse_frame(words)
            if all(present) and parsed.ok and parsed.frame.ftype != frames.FrameType.IDLE:
                return True
        return False

    assert any(halo_at(jump + RESTART_HALO_LAST) for jump in timeline.jumps), \
        "no halo frame 16 cycles after a timeline restart"


@cocotb.test()
async def dead_lane(dut):
    """A dead lane over four orbits of 64: every crossing degraded with the lane zeroed."""
    plan = random_plan(seed_of("test_lane_path", "dead_lane"), orbit=64, bcr_offset=0,
                       stamp_rows=True)
    plan.latencies = [min(latency, 50) for latency in plan.latencies]
    with_align(plan, 9)
    plan.crossings = 20 + 4 * plan.orbit + 20
    run = LanePath(dut, plan)
    dead = plan.remap[9]
    for crossing in range(20, plan.crossings + 20):
        run.env.serializer.inject(dead, crossing, Fault.silence())
    await run.start()
    await run.sync()
    await periodic_bcr(run, 4)
    await run.env.until(run.bcr_cycles[0] + PHASES * plan.crossings)
    await run.finish()
    run.check()

    for crossing in range(20, plan.crossings - 12):
        for point in ("main", "down"):
            rel = run.release(point, crossing)
            assert rel.degraded and not rel.passed[9] and rel.lanes[9] == [0] * 8


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic: quiet pins, an APB access in the first cycle after, clean restart."""
    seeds = seeds_of("test_lane_path", "reset_under_traffic")
    plan = random_plan(seeds[0], crossings=30)
    run = await clean_run(dut, plan)
    env, regs = run.env, run.regs
    await run.crossings(20)

    def pins():
        return (dut.out_valid.value.to_unsigned(), dut.out_data.value.to_unsigned(),
                int(dut.irq.value), int(dut.apb_pready.value))

    # reset in the middle of the frames, with an access held against it
    quiet = await pulse_reset(env, 6, pins, hold_access=True)

    # rst_n is sampled high at the next edge and the block leaves reset two edges later,
    # so the setup phase goes out in the second cycle from here
    await RisingEdge(dut.clk)
    await ReadOnly()
    quiet.append(pins())
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = regs.REG_ID
    await ReadOnly()
    quiet.append(pins())
    assert all(sample == (0, 0, 0, 0) for sample in quiet), quiet

    access = []
    for _ in range(2):
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await ReadOnly()
        access.append((int(dut.apb_pready.value), dut.apb_prdata.value.to_unsigned(),
                       int(dut.apb_pslverr.value)))
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    assert access[0][0] == 0 and access[1] == (1, ID_VALUE, 0), access
    assert await env.read(regs.REG_DELAY) == Delay().pack()

    # a fresh start behind the reset, compared from its own first cycle
    after = LanePath(dut, random_plan(seeds[1], crossings=40), env)
    await after.follow(run, reset=False)
    await after.sync()
    await after.crossings(after.plan.crossings)
    await after.finish()
    after.check()


async def lane_state_after_reset(env: Env, header_lag: int, read_lag: int) -> int:
    """LANE_STATUS sync of lane 0 after a reset, with frames from ``header_lag`` on.

    Both lags count from the first cycle whose inputs the block takes, the
    cycle that the lane-path model calls its origin. Returns the sync field
    read with its first access cycle ``read_lag`` cycles after it.
    """
    dut, regs = env.dut, env.regs
    dut.rst_n.value = 0
    await env.cycles(4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    origin = env.cycle + RESET_SYNC
    words = []
    for bx in range(6):
        words += Frame(bx=bx, lane_id=0, ftype=frames.FrameType.TOWER).words()
    env.serializer.place(0, origin + header_lag, words)

    await at_cycle(env, origin + read_lag - 2)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = regs.REG_LANE_BASE + regs.LANE_STATUS
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await ReadOnly()
    assert env.cycle == origin + read_lag, (env.cycle, origin + read_lag)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.apb_pready.value), "LANE_STATUS read without PREADY in its second cycle"
    state = dut.apb_prdata.value.to_unsigned() & 0x3
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await env.cycles(70)
    return state


async def states_after_reset(dut, cases) -> dict:
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    await env.reset()
    return {case: await lane_state_after_reset(env, *case) for case in cases}


@cocotb.test()
async def frame_after_reset(dut):
    """A header in the first cycle after reset starts sync, one a cycle earlier is ignored.

    A taken header locks the lane 20 cycles later. An ignored one leaves the
    lane to the next header, ten cycles on, so the reads have margin.
    """
    want = {(0, 25): 2, (-1, 25): 1, (-1, 34): 2}
    seen = await states_after_reset(dut, want)
    wrong = {key: value for key, value in seen.items() if want[key] != value}
    assert not wrong, (f"LANE_STATUS sync per (header, read) cycle after reset: {seen}, "
                       f"expected {want}")


@cocotb.test()
async def lock_status_timing(dut):
    """LANE_STATUS shows the receiver's confirm and locked states one cycle after it enters them.

    The receiver confirms from the cycle after a header and locks from the
    cycle after the second good CRC word, 19 cycles after the header.
    """
    header = 6
    want = {(header, header + 1): 0, (header, header + 2): 1, (header, header + 20): 1,
            (header, header + 21): 2}
    seen = await states_after_reset(dut, want)
    wrong = {key: value for key, value in seen.items() if want[key] != value}
    assert not wrong, (f"LANE_STATUS sync per (header, read) cycle: {seen}, expected {want}")


# ----------------------------------------------------------------------------
# Model cross-check
# ----------------------------------------------------------------------------
def test_model_release_rule():
    """The model's main release agrees with the closed form of the timing rules.

    A frame with latency L is in the window when ALIGN - floor((L + 2 - R) / 10)
    lies in 1 to 31, and is released when 10 ALIGN + R >= L + 14.
    """
    from model.lanepath import Timeline, build_frame, run_receiver

    for align in (1, 2, 5, 31):
        for phase in range(PHASES):
            setup = SetupConfig(orbit_len=3564, bcr_offset=50, h_left=0, h_down=0,
                                align=align, release_phase=phase)
            for latency in range(0, 10 * align + 20):
                cycles = 10 * (align + 8) + latency
                timeline = Timeline(setup, cycles, [0])
                words, valid = [0] * cycles, [0] * cycles
                for crossing in range(6):
                    start = BCR_EFFECT + PHASES * crossing + latency
                    frame = build_frame((50 + crossing) % 3564, 0, 1, [crossing] * 8)
                    words[start:start + 10], valid[start:start + 10] = frame, [1] * 10
                trace = run_receiver(timeline, words, valid, latency)

                distance = align - (latency + 2 - phase) // PHASES
                released = 1 <= distance <= 31 and PHASES * align + phase >= latency + 14
                check = BCR_EFFECT + PHASES * (4 + align) + phase
                sample = trace.samples["main"][check]
                seen = sample.valid and sample.tag.bx == 54
                assert seen == released, (align, phase, latency)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", [
    "clean_traffic",
    "clean_traffic_minimum_delays",
    "first_bcr_mid_crossing",
    "lane_errors",
    "lane_realignment",
    "bx_mismatch",
    "check_cycle_boundaries",
    "window_distances",
    "header_points_at_pending_slot",
    "long_orbit_wraps",
    "short_orbit",
    "bcr_errors",
    "restart_window_phases",
    "dead_lane",
    "reset_under_traffic",
    "frame_after_reset",
    "lock_status_timing",
])
def test_lane_path(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

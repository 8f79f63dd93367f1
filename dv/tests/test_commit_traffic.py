# ============================================================================
# test_commit_traffic.py : random commits under full lane traffic
# ============================================================================
import time
from collections import defaultdict
from copy import deepcopy
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional

import cocotb
import numpy as np
import pytest

import sim
from model import frames, hcal, showers
from model.chip import ChipModel, Commit
from model.config import BankConfig, SetupConfig
from model.frames import Frame, Mode, OutLane
from model.lanepath import latency_register
from tb.env import BCR_EFFECT, Delay, model_inputs
from tb.serializer import Fault
from test_lane_path import delays_for
from test_registers import (ARM, ARMED, EPOCH_SHIFT, MAIN_TO_HEADER, NUM_LANES, OUT_EPOCH_SHIFT,
                            PHASES, SHADOW_FREE, Bench, started)

FRAME_WORDS  = frames.FRAME_WORDS
EPOCH_MASK   = 0xF
POOL         = 37
TWIN_LANE    = 23
TWIN_LOGICAL = 5
MAX_LATENCY  = 12
ARM_LEAD     = 10
PROBE_EVERY  = 8
TAIL         = 6
TWIN_SHIFT   = 11

# Share of commit boundaries that must tell the banks apart. The fixed seeds give 84, 76 and
# 80 percent with the refined offsets in the frames, because some commits change nothing that
# the traffic shows. A run below its floor fails, since too few of its crossings could show a
# mixed result.
TELLING_FLOOR = {
    Mode.ECAL:     0.70,
    Mode.HCAL:     0.60,
    Mode.SELECTOR: 0.65,
}

MODE_KNOBS = {
    Mode.ECAL:     ("cluster", "fraction", "masks", "pid", "polarity", "erase", "enable", "remap",
                    "lane_ids"),
    Mode.HCAL:     ("cluster", "fraction", "masks", "enable", "remap", "lane_ids", "route",
                    "match"),
    Mode.SELECTOR: ("enable", "remap", "lane_ids", "kinds", "slot", "slot"),
}


# ----------------------------------------------------------------------------
# Banked registers
# ----------------------------------------------------------------------------
def bank_words(regs, bank: BankConfig) -> Dict[int, int]:
    """Shadow address and value of every banked register and LUT row that holds ``bank``."""
    words = {
        regs.BK_MODE:        (bank.chip_mode | bank.cluster3 << 2 | bank.erase << 3
                              | bank.polarity << 4 | bank.failover_en << 5),
        regs.BK_FRACTION:    bank.fraction,
        regs.BK_LANE_ENABLE: bank.lane_enable,
        regs.BK_SPARE:       bank.spare_lane | bank.spare_en << 8,
        regs.BK_OUT_LANE_ID: sum(value << (8 * lane) for lane, value in enumerate(bank.out_lane_id)),
        regs.BK_SOURCE_KIND: bank.source_kind,
        regs.BK_PI0_CTRL:    bank.pi0_min_et | bank.pi0_enable << regs.BK_PI0_CTRL_ENABLE_SHIFT,
        regs.BK_PI0_MASS_LO: bank.pi0_mass_lo,
        regs.BK_PI0_MASS_HI: bank.pi0_mass_hi,
    }
    for slot, (min_et, kind, count) in enumerate(bank.sel_slots):
        words[regs.BK_SEL_SLOT0 + 4 * slot] = min_et | kind << 16 | count << 20
    for lane in range(NUM_LANES):
        words[regs.BK_REMAP0 + 4 * lane] = bank.remap[lane]
    for word, slots in enumerate(bank.route):
        words[regs.BK_ROUTE0 + 4 * word] = sum((0x20 | index) << (8 * slot)
                                               for slot, index in enumerate(slots)
                                               if index is not None)
    for row in range(32):
        words[regs.BK_ADJ0 + 4 * row] = sum(
            int(bank.join_right[row][column]) << column
            | int(bank.join_up[row][column]) << (16 + column) for column in range(16))
    for word in range(16):
        words[regs.BK_PID_LUT0 + 4 * word] = sum(
            (bank.pid_lut[16 * word + entry] & 3) << (2 * entry) for entry in range(16))
    words = {regs.BANK_SHADOW_BASE + offset: value for offset, value in words.items()}
    for slot, rows in enumerate(bank.hcal_lut):
        for row, value in enumerate(rows):
            words[hcal.lut_address(regs.HLUT_SHADOW_BASE, slot, row)] = value
    return words


def random_route(rng: np.random.Generator) -> List:
    """Four slots of one ROUTE word, a fifth of them empty."""
    return [None if rng.random() < 0.2 else int(rng.integers(0, hcal.ECAL_MAXIMA))
            for _ in range(hcal.SLOTS)]


def random_row(rng: np.random.Generator) -> int:
    return int(rng.integers(0, 1 << 32))


def random_slot(rng: np.random.Generator) -> tuple:
    """MIN_ET, type and COUNT of one selector type slot."""
    return (int(rng.integers(0, 400)), int(rng.integers(0, 3)), int(rng.integers(0, 5)))


def used_mask(mode: int) -> int:
    return sum(1 << lane for lane in frames.used_lanes(mode))


# ----------------------------------------------------------------------------
# Traffic run
# ----------------------------------------------------------------------------
@dataclass
class Outcome:
    """Comparison of one run against the model."""

    commits: int = 0
    crossings: int = 0
    frames: int = 0
    mixed: int = 0
    other_bank: int = 0
    neither: int = 0
    split_epoch: int = 0
    wrong_epoch: int = 0
    missing: int = 0
    boundaries: int = 0
    telling: int = 0
    flagged: int = 0
    candidates: int = 0
    notes: List[str] = field(default_factory=list)


class TrafficRun:
    """One chip under shower traffic with commits, checked crossing by crossing."""

    knobs = MODE_KNOBS

    def __init__(self, bench: Bench, mode: int, seed: int, orbit: int, offset: int,
                 delay: Optional[Delay] = None, natural_bcr: bool = True,
                 max_latency: int = MAX_LATENCY):
        self.bench = bench
        self.env = bench.env
        self.regs = bench.regs
        self.mode = mode
        self.rng = np.random.default_rng(seed)
        self.orbit = orbit
        self.offset = offset
        self.start_orbit = orbit
        self.start_offset = offset
        self.natural_bcr = natural_bcr
        self.latencies = [int(value) for value in self.rng.integers(0, max_latency, NUM_LANES)]
        need = list(self.latencies)
        need[TWIN_LOGICAL] = max(need[TWIN_LOGICAL], need[TWIN_LANE])
        phase = int(self.rng.integers(0, PHASES))
        self.delay = delay or delays_for(need, list(range(NUM_LANES)), phase)
        self.pool = [self._payloads() for _ in range(POOL)]
        self.banks: List[BankConfig] = [BankConfig()]
        self.physical = [bank_words(self.regs, BankConfig()), bank_words(self.regs, BankConfig())]
        self.commits: List[Commit] = []
        self.crossings: List[int] = []
        self.pins = {}
        self.force_hunt = defaultdict(list)
        self.setup_writes = []
        self.origin = None
        self.free_at = 0
        self.running = True
        self.wraps = 0
        self.result = None
        self.model = None
        self.started = time.monotonic()

    # ------------------------------------------------------------------------
    # Lane payloads
    # ------------------------------------------------------------------------
    def _maxima_payload(self) -> List[int]:
        et = self.rng.integers(0, 1024, 8) * (self.rng.random(8) < 0.6)
        address = self.rng.integers(0, 64, 8)
        flags = self.rng.integers(0, 4, 8)
        return [int(et[k] | address[k] << 10 | flags[k] << 16) for k in range(8)]

    def _payloads(self) -> List[List[int]]:
        if self.mode == Mode.SELECTOR:
            return [self._maxima_payload() if lane < 16 else [0] * 8 for lane in range(NUM_LANES)]
        towers = showers.shower_image(self.rng)
        preshower, bipad = showers.preshower_bits(self.rng, towers)
        lanes = showers.crossing_payloads(towers, preshower, bipad)
        if self.mode == Mode.HCAL:
            for lane in range(18, 22):
                lanes[lane] = self._maxima_payload()
            lanes[22] = [0] * 8
        return lanes

    def source(self, lane: int, crossing: int, bx: int) -> Optional[Frame]:
        logical = TWIN_LOGICAL if lane == TWIN_LANE else lane
        kind = frames.input_type(self.mode, logical)
        if kind is None:
            return None
        image = crossing + (TWIN_SHIFT if lane == TWIN_LANE else 0)
        return Frame(bx=bx, lane_id=logical, ftype=kind,
                     payload=self.pool[image % POOL][logical])

    def _sample(self, cycle: int):
        dut = self.env.dut
        self.pins[cycle] = (dut.phy_data.value.to_unsigned(), dut.phy_valid.value.to_unsigned(),
                            int(dut.bcr.value))

    # ------------------------------------------------------------------------
    # Start
    # ------------------------------------------------------------------------
    async def setup_lanes(self, silent=()):
        """Senders, lane latencies and timing. Lanes in ``silent`` send nothing."""
        bench, env, regs = self.bench, self.env, self.regs
        used = set(frames.used_lanes(self.mode))
        for lane in range(NUM_LANES):
            logical = TWIN_LOGICAL if lane == TWIN_LANE else lane
            env.serializer.setup(lane, lane_id=logical, latency=self.latencies[lane],
                                 active=logical in used and lane not in silent)
            if self.latencies[lane]:
                await bench.put(bench.map.lane(lane, regs.LANE_LATENCY),
                                latency_register(self.latencies[lane]), what="lane latency")
        env.serializer.set_source(self.source)
        await bench.setup_timing(self.delay, self.orbit, self.offset)

        # the new release phase moves the output frames, which may be cut once
        for monitor in env.monitors:
            monitor.resync(env.cycle + self.delay.phase + MAIN_TO_HEADER + 2 * PHASES)

    async def start(self, first_bank: Optional[BankConfig] = None):
        """Lanes, timing and a first full bank, then the first BCR and traffic."""
        bench, env = self.bench, self.env
        self.origin = env.reset_release
        env.add_sampler(self._sample)
        await self.setup_lanes()

        bank = first_bank or self.initial_bank()
        await self.write_shadow(bank)
        await bench.bcr()
        env.serializer.start(env.timeline.locate(env.cycle)[0] + 1)
        if self.natural_bcr:
            cocotb.start_soon(self._orbit_bcrs())
        await env.cycles(3 * PHASES)
        await self.arm(bench.crossing_ahead(ARM_LEAD), bank)

    def initial_bank(self) -> BankConfig:
        rng = self.rng
        bank = BankConfig(chip_mode=self.mode, lane_enable=used_mask(self.mode),
                          out_lane_id=[int(value) for value in rng.integers(0, 32, 4)])
        if self.mode != Mode.SELECTOR:
            join_right, join_up = showers.random_masks(rng, keep=0.9)
            bank.join_right, bank.join_up = join_right.tolist(), join_up.tolist()
            bank.fraction = int(rng.integers(0, 64))
        if self.mode == Mode.ECAL:
            bank.pid_lut = [int(value) for value in rng.integers(0, 4, 256)]
        if self.mode == Mode.SELECTOR:
            bank.source_kind = int(rng.integers(0, 1 << 16))
            bank.sel_slots = [random_slot(rng) for _ in range(3)]
        if self.mode == Mode.HCAL:
            bank.route = [random_route(rng) for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
            bank.hcal_lut = [[random_row(rng) for _ in range(hcal.LUT_ROWS)]
                             for _ in range(hcal.SLOTS)]
        return bank

    async def _orbit_bcrs(self):
        """A BCR acting at phase 0 of every BX ID BCR_OFFSET, which must change nothing."""
        env = self.env
        while self.running:
            crossing = env.timeline.locate(env.cycle + BCR_EFFECT + 2)[0] + 1
            while env.timeline.bx(crossing) != self.offset:
                crossing += 1
            cycle = env.timeline.start(crossing) - BCR_EFFECT

            # look again close to the wrap, because a setup write may have moved it
            if cycle - env.cycle > 2 * PHASES:
                await env.until(cycle - 2 * PHASES)
                continue
            await self.bench.bcr(cycle)
            self.wraps += 1

    # ------------------------------------------------------------------------
    # Commit
    # ------------------------------------------------------------------------
    async def write_shadow(self, bank: BankConfig, first_setup: Optional[int] = None):
        """Write the registers in which ``bank`` differs from the shadow bank's content."""
        bench = self.bench
        shadow = self.physical[len(self.banks) & 1]
        words = bank_words(self.regs, bank)
        for address, value in words.items():
            if shadow[address] == value:
                continue
            access = await bench.write(address, value, setup=first_setup)
            first_setup = None
            if access.error:
                bench.note(f"shadow write of {bench.map.name(address)} completing in cycle "
                           f"{access.last} refused, the bank was due free from cycle "
                           f"{self.free_at}")
                await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                        "shadow bank free after a refused write")
                await bench.put(address, value, what="retry")
            shadow[address] = value

    async def arm(self, crossing: int, bank: BankConfig, probe: bool = False) -> int:
        """COMMIT_BX and ARM for ``crossing``. The bank must be in the shadow bank."""
        bench, env = self.bench, self.env
        commit_bx = await bench.arm(crossing)
        self.commits.append(Commit(arm_cycle=bench.apb.accesses[-1].last - self.origin,
                                   commit_bx=commit_bx))
        self.banks.append(bank)
        self.crossings.append(crossing)
        self.free_at = bench.maxima_header(crossing) + FRAME_WORDS
        if probe:
            await self.probe_in_use(crossing)
        return commit_bx

    async def probe_in_use(self, crossing: int):
        """Shadow write and ARM refused after the fire, and a shadow write refused in the
        cycle before the first maxima header of the new epoch."""
        bench, env = self.bench, self.env
        fraction = bench.map.shadow(self.regs.BK_FRACTION)
        await env.until(bench.fire_cycle(crossing) + 1)
        await bench.put(fraction, 1, error=True, what="shadow bank in use")
        await bench.put(self.regs.REG_CONTROL, ARM, error=True, what="ARM while in use")
        header = bench.maxima_header(crossing)
        if env.cycle + 1 >= header - 3:
            raise AssertionError("the in-use window closed before the probes completed")
        await bench.put(fraction, 1, error=True, setup=header - 3,
                        what="shadow bank in use, last cycle before the maxima header")

    def mutate(self, bank: BankConfig) -> BankConfig:
        """Two random changes whose effect shows in the output frames."""
        rng = self.rng
        bank = deepcopy(bank)
        knobs = self.knobs[Mode(self.mode)]
        for knob in rng.choice(knobs, size=min(2, len(knobs)), replace=False):
            self.turn(bank, str(knob))
        return bank

    def turn(self, bank: BankConfig, knob: str):
        """One random change of ``bank`` in place."""
        rng = self.rng
        if knob == "cluster":
            bank.cluster3 ^= 1
        elif knob == "fraction":
            bank.fraction = int(rng.integers(0, 64))
            bank.cluster3 = 1
        elif knob == "masks":
            join_right, join_up = showers.random_masks(rng, keep=0.9)
            for row in rng.choice(32, size=2, replace=False):
                bank.join_right[row] = join_right[row].tolist()
                bank.join_up[row] = join_up[row].tolist()
        elif knob == "pid":
            for word in rng.choice(16, size=2, replace=False):
                for entry in range(16):
                    bank.pid_lut[16 * word + entry] = int(rng.integers(0, 4))
        elif knob == "polarity":
            bank.polarity ^= 1
        elif knob == "erase":
            bank.erase ^= 1
        elif knob == "enable":
            used = frames.used_lanes(self.mode)
            off = [lane for lane in used if not bank.lane_enable >> lane & 1]
            lane = int(rng.choice(off)) if len(off) > 2 else int(rng.choice(used))
            bank.lane_enable ^= 1 << lane
        elif knob == "remap":
            twin = bank.remap[TWIN_LOGICAL] == TWIN_LANE
            bank.remap[TWIN_LOGICAL] = TWIN_LOGICAL if twin else TWIN_LANE
        elif knob == "lane_ids":
            bank.out_lane_id = [int(value) for value in rng.integers(0, 32, 4)]
        elif knob == "kinds":
            for lane in rng.choice(16, size=3, replace=False):
                bank.source_kind ^= 1 << int(lane)
        elif knob == "slot":
            slots = list(bank.sel_slots)
            slots[int(rng.integers(0, 3))] = random_slot(rng)
            bank.sel_slots = slots
        elif knob == "route":
            for word in rng.choice(len(bank.route), size=2, replace=False):
                bank.route[word] = random_route(rng)
        elif knob == "match":
            for _ in range(3):
                slot = int(rng.integers(0, hcal.SLOTS))
                bank.hcal_lut[slot][int(rng.integers(0, hcal.LUT_ROWS))] = random_row(rng)

    async def random_commit(self, probe: bool = False, bank: Optional[BankConfig] = None):
        """Next commit as soon as the shadow bank is free."""
        bench, env = self.bench, self.env
        shadow = self.physical[len(self.banks) & 1]
        while bank is None or bank_words(self.regs, bank) == shadow:
            bank = self.mutate(self.banks[-1])
        setup = self.free_at - 2 if self.free_at - 2 > env.cycle else None
        await self.write_shadow(bank, first_setup=setup)
        crossing = bench.crossing_ahead(ARM_LEAD) + int(self.rng.integers(0, 3))
        await self.arm(crossing, bank, probe)

    def crossing_with_bx(self, bx: int, lead: int = ARM_LEAD) -> int:
        """First crossing with BX ID ``bx`` whose commit comparison is ``lead`` cycles away."""
        bench = self.bench
        crossing = bench.crossing_ahead(lead)
        while self.env.timeline.bx(crossing) != bx:
            crossing += 1
        return crossing

    async def arm_bx(self, commit_bx: int, bank: BankConfig):
        """COMMIT_BX and ARM without a crossing on the present timeline."""
        bench, regs = self.bench, self.regs
        await bench.put(regs.REG_COMMIT_BX, commit_bx, what="commit setup")
        access = await bench.put(regs.REG_CONTROL, ARM, what="arm")
        self.commits.append(Commit(arm_cycle=access.last - self.origin, commit_bx=commit_bx))
        self.banks.append(bank)

    async def force_hunt_lane(self, lane: int):
        access = await self.bench.put(self.bench.map.lane(lane, self.regs.LANE_CTRL), 1,
                                      what="force hunt")
        self.force_hunt[lane].append(access.last)

    async def finish(self):
        """Let the last commit's crossings leave, then stop the traffic."""
        bench, env = self.bench, self.env
        last = env.timeline.locate(env.cycle)[0] if len(self.crossings) < len(self.commits) \
            else self.crossings[-1]
        await env.until(bench.maxima_header(last + TAIL) + FRAME_WORDS + 2)
        self.running = False
        count = len(self.commits)
        want = (count & EPOCH_MASK) << EPOCH_SHIFT | (count & EPOCH_MASK) << OUT_EPOCH_SHIFT \
            | SHADOW_FREE
        await bench.expect(self.regs.REG_STATUS, want, mask=0xFF3, what=f"after {count} commits")

    # ------------------------------------------------------------------------
    # Model and comparison
    # ------------------------------------------------------------------------
    def run_model(self):
        env = self.env
        setup = SetupConfig(orbit_len=self.start_orbit, bcr_offset=self.start_offset,
                            h_left=self.delay.h_left, h_down=self.delay.h_down,
                            align=self.delay.align, release_phase=self.delay.phase,
                            lane_latency=list(self.latencies))
        words, valid, bcr = model_inputs(self.pins, self.origin, env.cycle - 1, idle=(0, 0, 0))
        self.model = ChipModel(setup, dict(enumerate(self.banks)), self.commits)
        force_hunt = {lane: [cycle - self.origin for cycle in cycles]
                      for lane, cycles in self.force_hunt.items()}
        writes = [replace(write, cycle=write.cycle - self.origin) for write in self.setup_writes]
        self.result = self.model.run(words, valid, bcr, force_hunt=force_hunt,
                                     setup_writes=writes)

    def compare(self, skip=()) -> Outcome:
        """Every frame from the first settled crossing on, grouped by crossing.

        Headers inside a ``skip`` range of cycles are left out.
        """
        env, result, model = self.env, self.result, self.model
        outcome = Outcome(commits=len(self.commits))
        received = [{item.cycle: item.words for item in monitor.frames}
                    for monitor in env.monitors]
        cut = BCR_EFFECT + self.delay.phase + MAIN_TO_HEADER + 2 * PHASES
        settle = env.moves[0] + cut
        skip = list(skip) + [(move + BCR_EFFECT - FRAME_WORDS, move + cut)
                             for move in env.moves[1:]]
        last = env.cycle - FRAME_WORDS

        groups = defaultdict(list)
        for lane_frames in result.frames:
            for frame in lane_frames:
                cycle = frame.header_cycle + self.origin
                if cycle < settle or cycle > last:
                    continue
                if any(begin <= cycle < end for begin, end in skip):
                    continue
                crossing = env.crossing_at(frame.lane, cycle)
                groups[crossing].append(frame)

        for crossing in sorted(groups):
            expected = groups[crossing]
            outcome.crossings += 1
            outcome.frames += len(expected)
            outcome.flagged += sum(1 for frame in expected if frame.lane == OutLane.MAXIMA
                                   and frame.frame_type == frames.FrameType.MAXIMA
                                   for word in frame.words[1:9] if word >> 16 & 3)
            outcome.candidates += sum(1 for frame in expected
                                      if frame.frame_type == frames.FrameType.CANDIDATES
                                      for word in frame.words[1:9] if word)
            seen = [received[frame.lane].get(frame.header_cycle + self.origin)
                    for frame in expected]
            if all(words == frame.words for words, frame in zip(seen, expected)):
                continue
            self._classify(outcome, crossing, expected, seen)

        if len(result.commit_cycles) != len(self.commits):
            outcome.notes.append(f"the model fired {len(result.commit_cycles)} of "
                                 f"{len(self.commits)} commits")
        self._boundaries(outcome, groups)
        return outcome

    def _under(self, frame, count: int):
        rel = frame.release
        for other in self.model.frames_under(self.result, rel.point, rel.check_cycle, count):
            if other.lane == frame.lane:
                return other.words
        return None

    def _classify(self, outcome: Outcome, crossing: int, expected, seen):
        result = self.result
        bx = expected[0].bx
        if any(words is None for words in seen):
            outcome.missing += 1
            lanes = [frame.lane for frame, words in zip(expected, seen) if words is None]
            outcome.notes.append(f"crossing {crossing} (BX {bx}): no frame on lanes {lanes}")
            return

        reported = {words[0] & EPOCH_MASK for words in seen}
        counts = [result.counts[(frame.release.point, frame.release.check_cycle)]
                  for frame in expected]
        detail = (f"crossing {crossing} (BX {bx}): epochs seen {sorted(reported)}, "
                  f"expected {counts[0] & EPOCH_MASK}")
        if len(reported) > 1:
            outcome.mixed += 1
            outcome.split_epoch += 1
            outcome.notes.append(f"mixed, {detail}, frames report different epochs")
            return

        epoch = reported.pop()
        count = next((value for value in (counts[0], counts[0] - 1, counts[0] + 1)
                      if value >= 0 and value & EPOCH_MASK == epoch and value < len(self.banks)),
                     None)
        under = [self._under(frame, count) if count is not None else None for frame in expected]
        if count is not None and all(words == want for words, want in zip(seen, under)):
            outcome.wrong_epoch += 1
            outcome.notes.append(f"wrong epoch, {detail}, data of epoch {epoch} throughout")
            return

        outcome.mixed += 1
        others = [value for value in (counts[0] - 1, counts[0] + 1)
                  if 0 <= value < len(self.banks) and value != count]
        for other in others:
            if all(words == self._under(frame, other) for words, frame in zip(seen, expected)):
                outcome.other_bank += 1
                outcome.notes.append(f"mixed, {detail}, data of commit count {other}")
                return
        outcome.neither += 1
        lanes = [frame.lane for frame, words in zip(expected, seen) if words != frame.words]
        outcome.notes.append(f"mixed, {detail}, lanes {lanes} match neither bank")

    def _boundaries(self, outcome: Outcome, groups):
        """Commit boundaries whose first crossing differs from the old bank's result.

        Only these can show a commit taken one crossing early or late.
        """
        counts = {}
        for crossing, expected in groups.items():
            main = [frame for frame in expected if frame.release.point == "main"]
            if main:
                counts[crossing] = (self.result.counts[("main", main[0].release.check_cycle)],
                                    main)
        for crossing in sorted(counts):
            count, main = counts[crossing]
            if crossing - 1 not in counts or counts[crossing - 1][0] != count - 1:
                continue
            outcome.boundaries += 1
            if any(self._under(frame, count - 1)[1:9] != frame.words[1:9] for frame in main):
                outcome.telling += 1

    def report(self, outcome: Outcome, label: str):
        seconds = time.monotonic() - self.started
        self.env.dut._log.info(
            f"{label}: {outcome.commits} commits, {outcome.crossings} crossings and "
            f"{outcome.frames} frames checked, {outcome.mixed} mixed ({outcome.other_bank} with "
            f"the other bank's data, {outcome.neither} with neither, {outcome.split_epoch} with "
            f"split epochs), {outcome.wrong_epoch} under the wrong epoch, {outcome.missing} "
            f"missing, {outcome.telling} of {outcome.boundaries} commit boundaries tell the "
            f"banks apart, {outcome.flagged} maxima with flags, {outcome.candidates} "
            f"candidates, {self.wraps} BCRs on the orbit wrap, {seconds:.1f} s")

    def check(self, outcome: Outcome, label: str):
        bench = self.bench
        self.report(outcome, label)
        for note in outcome.notes[:20]:
            bench.note(note)
        bench.check(outcome.mixed == 0, f"{outcome.mixed} mixed crossings")
        bench.check(outcome.wrong_epoch == 0 and outcome.missing == 0,
                    f"{outcome.wrong_epoch} crossings under the wrong epoch, "
                    f"{outcome.missing} with missing frames")
        bench.check(outcome.crossings > 0, "no crossing compared")
        for cycle, text in self.env.monitor_errors()[:20]:
            bench.note(f"monitor, cycle {cycle}: {text}")


# ----------------------------------------------------------------------------
# Target 3
# ----------------------------------------------------------------------------
async def random_commits(dut, mode: int, count: int = 200):
    bench = await started(dut)
    seed = bench.seed * 31 + int(mode)
    rng = np.random.default_rng(seed)
    orbit = int(rng.integers(150, 400))
    run = TrafficRun(bench, mode, seed, orbit, int(rng.integers(0, orbit)))
    await run.start()
    for index in range(count):
        await run.random_commit(probe=index % PROBE_EVERY == PROBE_EVERY - 1)
    await run.finish()
    run.run_model()
    outcome = run.compare()
    run.check(outcome, f"{Mode(mode).name} mode")

    floor = TELLING_FLOOR[mode]
    bench.check(outcome.boundaries > 0 and outcome.telling >= floor * outcome.boundaries,
                f"{outcome.telling} of {outcome.boundaries} commit boundaries tell the banks "
                f"apart, below the floor of {floor:.0%}")
    bench.finish()


@cocotb.test()
async def commits_ecal(dut):
    """200 random commits under shower traffic in ECAL mode, no mixed crossing."""
    await random_commits(dut, Mode.ECAL)


@cocotb.test()
async def commits_hcal(dut):
    """200 random commits under shower traffic in HCAL mode, no mixed crossing."""
    await random_commits(dut, Mode.HCAL)


@cocotb.test()
async def commits_selector(dut):
    """200 random commits under maxima traffic in selector mode, no mixed crossing."""
    await random_commits(dut, Mode.SELECTOR)


# ----------------------------------------------------------------------------
# Corner cases
# ----------------------------------------------------------------------------
async def directed_run(dut, delay: Optional[Delay] = None, orbit: int = 64, offset: int = 9,
                       natural_bcr: bool = True, max_latency: int = MAX_LATENCY,
                       mode: int = Mode.ECAL) -> TrafficRun:
    bench = await started(dut)
    run = TrafficRun(bench, mode, bench.seed * 17 + orbit, orbit, offset, delay,
                     natural_bcr=natural_bcr, max_latency=max_latency)
    await run.start()
    return run


async def finish_directed(run: TrafficRun, label: str, commits: int, fire_cycles=()):
    """Compare the run and check the cycles in which chosen commits must fire.

    ``fire_cycles`` maps a commit number to the cycle of its comparison.
    """
    await run.finish()
    run.run_model()
    outcome = run.compare()
    run.check(outcome, label)
    fired = [cycle + run.origin for cycle in run.result.commit_cycles]
    run.bench.check(len(fired) == commits,
                    f"the model fired {len(fired)} commits, expected {commits}")
    for index, cycle in dict(fire_cycles).items():
        run.bench.check(index < len(fired) and fired[index] == cycle,
                        f"commit {index + 1} fired in cycle "
                        f"{fired[index] if index < len(fired) else None} of the model, "
                        f"intended {cycle}")


async def commits_on_wrap(dut, delay: Delay, max_latency: int):
    run = await directed_run(dut, delay, max_latency=max_latency)
    for bx in (run.orbit - 1, 0, run.orbit - 1, 0):
        bank = run.mutate(run.banks[-1])
        await run.env.until(run.free_at - 3)
        await run.write_shadow(bank)
        await run.arm(run.crossing_with_bx(bx), bank)
    await finish_directed(run, f"COMMIT_BX on the orbit wrap, {delay}", 5)
    run.bench.check(run.wraps >= 2, f"{run.wraps} BCRs on the orbit wrap")
    run.bench.finish()


@cocotb.test()
async def commit_on_wrap_min_align(dut):
    """COMMIT_BX = ORBIT_LEN - 1 and 0 with ALIGN 1 under traffic, BCR on every wrap."""
    await commits_on_wrap(dut, Delay(0, 0, 1, 9), max_latency=5)


@cocotb.test()
async def commit_on_wrap_max_align(dut):
    """COMMIT_BX = ORBIT_LEN - 1 and 0 with ALIGN 31 under traffic, BCR on every wrap."""
    await commits_on_wrap(dut, Delay(2, 3, 31, 4), max_latency=MAX_LATENCY)


@cocotb.test()
async def commit_at_timeline_move(dut):
    """Commits that fire in the BCR cycle and in the first crossing after a move."""
    run = await directed_run(dut, natural_bcr=False, orbit=97, offset=40)
    bench, env = run.bench, run.env
    for _ in range(3):
        await run.random_commit()

    # the left point reads COMMIT_BX right after the move
    await env.until(run.free_at)
    bank = run.mutate(run.banks[-1])
    await run.write_shadow(bank)
    now = env.timeline.locate(env.cycle)[0]
    commit_bx = (run.offset - run.delay.h_left) % run.orbit
    await run.arm_bx(commit_bx, bank)
    move = env.timeline.start(now + 3) + 5
    bench.check(bench.fire_cycle(run.crossing_with_bx(commit_bx, 0)) > move,
                "the commit would fire before the move")
    await bench.bcr(move - BCR_EFFECT)
    intended = {4: move + run.delay.phase}

    # the comparison in the last cycle before the restart still sees the old timeline
    await env.until(env.timeline.start(env.timeline.locate(env.cycle)[0] + 3 * PHASES))
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(), "first commit")
    bank = run.mutate(run.banks[-1])
    await run.write_shadow(bank)
    crossing = bench.crossing_ahead(4 * PHASES)
    await run.arm_bx(env.timeline.bx(crossing), bank)
    intended[5] = bench.fire_cycle(crossing)
    await bench.bcr(intended[5] + 1 - BCR_EFFECT)
    await env.cycles(4 * PHASES)
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(), "second commit")
    await finish_directed(run, "commits at a timeline move", 6, intended)
    bench.check(len(env.moves) == 3, f"{len(env.moves)} moves of the timeline, expected 3")
    bench.finish()


@cocotb.test()
async def commit_in_realignment(dut):
    """Commits while one lane relocks after a loss of lock and another after FORCE_HUNT."""
    run = await directed_run(dut, orbit=131, offset=70)
    bench, env = run.bench, run.env
    await run.random_commit()

    # lane 3 misses four headers up to the commit crossing and relocks behind it
    await env.until(run.free_at - 3)
    bank = run.mutate(run.banks[-1])
    await run.write_shadow(bank)
    crossing = bench.crossing_ahead(6 * PHASES)
    for silent in range(crossing - 3, crossing + 2):
        env.serializer.inject(3, silent, Fault.silence())
    await run.arm(crossing, bank)

    # lane 7 goes to hunt in the crossing before the next commit
    bank = run.mutate(run.banks[-1])
    await env.until(run.free_at - 3)
    await run.write_shadow(bank)
    crossing = bench.crossing_ahead(3 * PHASES)
    await run.arm(crossing, bank)
    await env.until(bench.fire_cycle(crossing) - PHASES)
    await run.force_hunt_lane(7)
    await run.random_commit()
    await finish_directed(run, "commits in realignment", 5)

    # the first crossing of each directed commit has its lane zeroed
    for count, lane in ((3, 3), (4, 7)):
        releases = [rel for rel in run.result.releases["main"]
                    if run.result.counts[("main", rel.check_cycle)] == count]
        bench.check(releases and not releases[0].passed[lane] and releases[0].degraded,
                    f"lane {lane} passed in the first crossing of commit {count}")
    bench.finish()


@cocotb.test()
async def mode_changes(dut):
    """Chip mode changed by commit under ECAL traffic, through HCAL and selector mode."""
    run = await directed_run(dut, orbit=211, offset=3)
    for mode in (Mode.SELECTOR, Mode.ECAL, Mode.HCAL, Mode.SELECTOR, Mode.HCAL, Mode.ECAL):
        bank = run.mutate(run.banks[-1])
        bank.chip_mode = int(mode)
        await run.random_commit(bank=bank)
    await finish_directed(run, "mode changes", 7)
    run.bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "commits_ecal",
    "commits_hcal",
    "commits_selector",
    "commit_on_wrap_min_align",
    "commit_on_wrap_max_align",
    "commit_at_timeline_move",
    "commit_in_realignment",
    "mode_changes",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_commit_traffic(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

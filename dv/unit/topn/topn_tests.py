# ============================================================================
# topn_tests.py : cocotb tests of epc_topn
# ============================================================================
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pion_reference
from model import selector
from model.selector import ELECTRON, HADRON, PHOTON, Slot
from pion_reference import PION
from tb.cases import seed_of

CLOCK_PS        = 2500
NUM_SOURCES     = 16
NUM_BLOCKS      = 8
CROSSING_CYCLES = 10
LATENCY         = 27
ET_MAX          = 1023
FLAG_PHOTON     = 1
FLAG_ELECTRON   = 2
SHOWN           = 8
OFFSET_BITS     = 8


# ----------------------------------------------------------------------------
# Stimulus records
# ----------------------------------------------------------------------------
@dataclass
class Config:
    """Both banks as seen on cfg_source_kind_i and cfg_sel_slot_i."""

    kinds: List[int] = field(default_factory=lambda: [0, 0])
    slots: List[List[Slot]] = field(default_factory=lambda: [[Slot()] * 3, [Slot()] * 3])

    def buses(self, sources: int = NUM_SOURCES) -> tuple:
        return selector.pack_source_kind(self.kinds, sources), selector.pack_slots(self.slots)


@dataclass
class Crossing:
    start: int
    sources: List[List[int]]
    bx: int
    epoch: int
    degraded: int
    label: str = ""
    cut: bool = False


@dataclass
class Pulse:
    cycle: int
    max_payload: int
    cand_payload: int
    bx: int
    epoch: int
    degraded: int


def word(et: int, address: int = 0, flags: int = 0, offsets: int = 0) -> int:
    return et | address << 10 | flags << 16 | offsets << 18


def lead(value: int, partner: int) -> int:
    """``value`` tagged as a neutral-pion lead whose partner is block ``partner``."""
    return value | 1 << 26 | partner << 27


def payload_bus(words: Sequence[int]) -> int:
    return sum(int(value) << (32 * index) for index, value in enumerate(words))


def block_bus(sources: Sequence[Sequence[int]], block: int, count: int = NUM_SOURCES) -> int:
    return sum(int(sources[lane][block]) << (32 * lane) for lane in range(count))


def random_sources(rng, low: int = 0, high: int = ET_MAX + 1, flags_high: int = 4,
                   zero: float = 0.0, junk: bool = False) -> List[List[int]]:
    """Random maxima words with random offsets. ``junk`` sets the ignored bits 31:26."""
    et = rng.integers(low, high, size=(NUM_SOURCES, NUM_BLOCKS))
    et[rng.random(et.shape) < zero] = 0
    address = rng.integers(0, 64, size=et.shape)
    flags = rng.integers(0, flags_high, size=et.shape)
    high_bits = rng.integers(0, 1 << 6, size=et.shape) if junk else np.zeros(et.shape, int)
    offsets = rng.integers(0, 1 << OFFSET_BITS, size=et.shape)
    return [[word(int(et[lane, block]), int(address[lane, block]), int(flags[lane, block]),
                  int(offsets[lane, block])) | int(high_bits[lane, block]) << 26
             for block in range(NUM_BLOCKS)] for lane in range(NUM_SOURCES)]


def random_slots(rng, center: int = 512, spread: int = 512, types: int = 3) -> List[Slot]:
    slots = []
    for _ in range(3):
        min_et = int(np.clip(center + rng.integers(-spread, spread + 1), 0, ET_MAX))
        slots.append(Slot(min_et=min_et, ptype=int(rng.integers(0, types)),
                          count=int(rng.integers(0, 5))))
    return slots


def tag_leads(rng, sources, most: int = 3, spare_bits: bool = True) -> List[List[int]]:
    """Up to ``most`` leads per lane with random partners, a lead's own block
    among them. ``spare_bits`` sets the ignored bits 31:30."""
    tagged = [list(lane) for lane in sources]
    for lane in tagged:
        for block in rng.choice(NUM_BLOCKS, size=int(rng.integers(0, most + 1)), replace=False):
            lane[block] = lead(lane[block] & ~(0xF << 26), int(rng.integers(0, NUM_BLOCKS)))
        if spare_bits:
            for block in range(NUM_BLOCKS):
                lane[block] |= int(rng.integers(0, 4)) << 30
    return tagged


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    """Inputs laid out per cycle before the run, outputs recorded per cycle.

    Cycle ``t`` is the period after rising edge ``t`` of the run. Inputs of
    cycle ``t`` are sampled at edge ``t + 1``. Cycles with no crossing word
    carry random data, index and crossing fields to show that they are ignored.
    """

    def __init__(self, dut, seed: int, config: Optional[Config] = None):
        self.dut = dut
        self.sources = len(dut.sel_in_data_i) // 32
        self.rng = np.random.default_rng(seed)
        self.crossings: List[Crossing] = []
        self.configs: Dict[int, Config] = {0: config or Config()}
        self.resets: Dict[int, int] = {}
        self.pulses: List[Pulse] = []
        self.errors: List[str] = []
        self.cycles = 0
        self.clock_started = False

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def add(self, start: int, sources, bx: Optional[int] = None, epoch: Optional[int] = None,
            degraded: Optional[int] = None, label: str = "", early: bool = False) -> Crossing:
        """``early`` lets the crossing start fewer than ten cycles after the last one, as
        after a timeline restart. It cuts the last crossing, whose payload is then undefined."""
        if self.crossings and start < self.crossings[-1].start + CROSSING_CYCLES:
            if not early or start <= self.crossings[-1].start:
                raise ValueError(f"crossing at {start} closer than {CROSSING_CYCLES} cycles")
            self.crossings[-1].cut = True
        # a reduced-size selector has no inputs beyond its own sources
        sources = [list(map(int, lane)) if index < self.sources else [0] * NUM_BLOCKS
                   for index, lane in enumerate(sources)]
        crossing = Crossing(start=start, sources=sources,
                            bx=int(self.rng.integers(0, 4096)) if bx is None else bx,
                            epoch=int(self.rng.integers(0, 16)) if epoch is None else epoch,
                            degraded=int(self.rng.integers(0, 2)) if degraded is None
                            else degraded, label=label)
        self.crossings.append(crossing)
        return crossing

    def series(self, first: int, sources_list, gap: int = CROSSING_CYCLES, **fields) -> int:
        """Crossings every ``gap`` cycles from ``first``. Returns the next free start."""
        start = first
        for sources in sources_list:
            self.add(start, sources, **fields)
            start += gap
        return start

    def configure(self, cycle: int, config: Config):
        """Configuration buses from ``cycle`` on."""
        self.configs[cycle] = config

    def drained(self) -> int:
        """First cycle in which no crossing is in flight any more."""
        return max([c.start + LATENCY + 1 for c in self.crossings] + [0])

    def bank_of(self, crossing: Crossing, cycle: int) -> tuple:
        config = self.config_at(cycle)
        bank = crossing.epoch & 1
        return config.kinds[bank], list(config.slots[bank])

    def config_at(self, cycle: int) -> Config:
        chosen = self.configs[0]
        for start in sorted(self.configs):
            if start <= cycle:
                chosen = self.configs[start]
        return chosen

    def reset_at(self, cycle: int, length: int = 3):
        """rst_n low from ``cycle`` for ``length`` cycles."""
        self.resets[cycle] = length

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------
    def _reset_low(self) -> set:
        low = set()
        for start, length in self.resets.items():
            low.update(range(start, start + length))
        return low

    async def run(self, tail: int = LATENCY + 12):
        dut = self.dut
        rng = self.rng
        last = max([c.start for c in self.crossings] + [0]) + NUM_BLOCKS + tail
        self.cycles = last
        words = {}
        for crossing in self.crossings:
            for block in range(NUM_BLOCKS):
                words[crossing.start + block] = (crossing, block)
        low = self._reset_low()

        if not self.clock_started:
            Clock(dut.clk, CLOCK_PS, unit="ps").start()
            self.clock_started = True

        # reset from random initial state, released away from the clock edge
        dut.rst_n.value = 0
        dut.sel_in_valid_i.value = 0
        await RisingEdge(dut.clk)
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.sel_valid_o.value):
                self.errors.append("sel_valid_o high in reset")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        buses = None
        for t in range(last):
            await RisingEdge(dut.clk)
            if t in low:
                dut.rst_n.value = 0
            elif t - 1 in low:
                dut.rst_n.value = 1
            config = self.config_at(t)
            if config.buses(self.sources) != buses:
                buses = config.buses(self.sources)
                dut.cfg_source_kind_i.value = buses[0]
                dut.cfg_sel_slot_i.value = buses[1]

            entry = words.get(t)
            if entry is None:
                dut.sel_in_valid_i.value = 0
                dut.sel_in_idx_i.value = int(rng.integers(0, 8))
                dut.sel_in_data_i.value = int.from_bytes(rng.bytes(4 * self.sources), "little")
                dut.sel_in_bx_i.value = int(rng.integers(0, 4096))
                dut.sel_in_epoch_i.value = int(rng.integers(0, 16))
                dut.sel_in_degraded_i.value = int(rng.integers(0, 2))
            else:
                crossing, block = entry
                dut.sel_in_valid_i.value = 1
                dut.sel_in_idx_i.value = block
                dut.sel_in_data_i.value = block_bus(crossing.sources, block, self.sources)
                if block == 0:
                    dut.sel_in_bx_i.value = crossing.bx
                    dut.sel_in_epoch_i.value = crossing.epoch
                    dut.sel_in_degraded_i.value = crossing.degraded
                else:
                    dut.sel_in_bx_i.value = int(rng.integers(0, 4096))
                    dut.sel_in_epoch_i.value = int(rng.integers(0, 16))
                    dut.sel_in_degraded_i.value = int(rng.integers(0, 2))

            await ReadOnly()
            if int(dut.sel_valid_o.value):
                self.pulses.append(Pulse(cycle=t,
                                         max_payload=dut.sel_max_payload_o.value.to_unsigned(),
                                         cand_payload=dut.sel_cand_payload_o.value.to_unsigned(),
                                         bx=int(dut.sel_bx_o.value),
                                         epoch=int(dut.sel_epoch_o.value),
                                         degraded=int(dut.sel_degraded_o.value)))
        await RisingEdge(dut.clk)

    # ------------------------------------------------------------------------
    # Expected values and comparison
    # ------------------------------------------------------------------------
    def expected(self, crossing: Crossing) -> selector.SelectorResult:
        config = self.config_at(crossing.start)
        bank = crossing.epoch & 1
        return pion_reference.select(crossing.sources, config.kinds[bank], config.slots[bank],
                                     crossing.bx)

    def surviving(self) -> List[Crossing]:
        """Crossings with no reset between their first word and their pulse."""
        low = self._reset_low()
        return [c for c in self.crossings
                if not any(c.start <= t <= c.start + LATENCY for t in low)]

    def check(self) -> List[selector.SelectorResult]:
        errors = self.errors
        pulses = {pulse.cycle: pulse for pulse in self.pulses}
        expected_cycles = set()
        results = []
        for crossing in self.surviving():
            # the bank in use must hold still, as it does at the top level
            steady = self.bank_of(crossing, crossing.start)
            if any(self.bank_of(crossing, t) != steady
                   for t in range(crossing.start, crossing.start + LATENCY + 1)):
                raise ValueError(f"crossing at {crossing.start}: its bank changes in flight")
            cycle = crossing.start + LATENCY
            expected_cycles.add(cycle)
            result = self.expected(crossing)
            results.append(result)
            want = (payload_bus(result.max_words), payload_bus(result.cand_words), crossing.bx,
                    crossing.epoch, crossing.degraded)
            pulse = pulses.get(cycle)
            if pulse is None:
                errors.append(f"crossing at {crossing.start} {crossing.label}: "
                              f"no sel_valid_o in cycle {cycle}")
                continue
            seen = (pulse.max_payload, pulse.cand_payload, pulse.bx, pulse.epoch, pulse.degraded)
            if crossing.cut:
                want = seen[:2] + want[2:]
            if seen != want:
                errors.append(f"crossing at {crossing.start} {crossing.label}: "
                              f"{describe(seen, want)}")

        # a crossing cut by a reset leaves no pulse
        extra = sorted(set(pulses) - expected_cycles)
        if extra:
            errors.append(f"sel_valid_o in unexpected cycles {extra[:SHOWN]}")
        return results

    def finish(self) -> List[selector.SelectorResult]:
        results = self.check()
        for text in self.errors[:SHOWN]:
            self.dut._log.error(text)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        self.dut._log.info("%d crossings checked", len(results))
        return results


def describe(seen, want) -> str:
    names = ("max", "cand", "bx", "epoch", "degraded")
    parts = []
    for name, got, expected in zip(names, seen, want):
        if got == expected:
            continue
        if name in ("max", "cand"):
            got_words = [got >> (32 * k) & 0xFFFFFFFF for k in range(8)]
            want_words = [expected >> (32 * k) & 0xFFFFFFFF for k in range(8)]
            parts.append(f"{name} seen [{' '.join(f'{w:08x}' for w in got_words)}] "
                         f"expected [{' '.join(f'{w:08x}' for w in want_words)}]")
        else:
            parts.append(f"{name} seen {got} expected {expected}")
    return "; ".join(parts)


def same_banks(kind: int, slots: Sequence[Slot]) -> Config:
    return Config(kinds=[kind, kind], slots=[list(slots), list(slots)])


def filled(value: int) -> List[List[int]]:
    return [[value] * NUM_BLOCKS for _ in range(NUM_SOURCES)]


# ----------------------------------------------------------------------------
# Random crossings
# ----------------------------------------------------------------------------
def random_mix(rng, count: int) -> List[List[List[int]]]:
    """Wide, narrow, sparse and fully occupied crossings in turn."""
    crossings = []
    for index in range(count):
        kind = index % 4
        if kind == 0:
            crossings.append(random_sources(rng, junk=True))
        elif kind == 1:
            base = int(rng.integers(0, ET_MAX - 6))
            crossings.append(random_sources(rng, base, base + 6))
        elif kind == 2:
            crossings.append(random_sources(rng, zero=0.9))
        else:
            crossings.append(random_sources(rng, 1))
    return crossings


@cocotb.test()
async def random_crossings(dut):
    """Random crossings with a random epoch each, banks and slots changed between segments."""
    seed = seed_of("topn_tests", "random_crossings")
    bench = Bench(dut, seed)
    rng = bench.rng
    for segment in range(6):
        config = Config(kinds=[int(rng.integers(0, 1 << 16)) for _ in range(2)],
                        slots=[random_slots(rng), random_slots(rng, 40, 40)])
        if segment % 3 == 2:
            config.slots = [random_slots(rng, 3, 3), random_slots(rng, 1000, 23)]
        start = bench.drained()
        bench.configure(start, config)
        bench.series(start + 1, random_mix(rng, 40))
    await bench.run()
    results = bench.finish()

    # the stimulus must reach the interesting outcomes
    slot_results = [(len(r.selected[s]), r.eligible[s]) for r in results for s in range(3)]
    assert any(picked == 4 < eligible for picked, eligible in slot_results)
    assert any(0 < eligible < 4 and picked == eligible for picked, eligible in slot_results)
    assert any(eligible and not picked for picked, eligible in slot_results)


@cocotb.test()
async def crossing_gaps(dut):
    """Crossings 10 to 16 cycles apart keep their fixed latency."""
    seed = seed_of("topn_tests", "crossing_gaps")
    bench = Bench(dut, seed)
    rng = bench.rng
    bench.configure(0, Config(kinds=[0x00FF, 0xF0F0],
                              slots=[random_slots(rng, 200, 200), random_slots(rng, 300, 300)]))
    start = 3
    for sources in random_mix(rng, 60):
        bench.add(start, sources)
        start += int(rng.integers(CROSSING_CYCLES, CROSSING_CYCLES + 7))
    await bench.run()
    bench.finish()


@cocotb.test()
async def back_to_back_full(dut):
    """Every input nonzero, a crossing every ten cycles, no crossing lost."""
    seed = seed_of("topn_tests", "back_to_back_full")
    bench = Bench(dut, seed)
    rng = bench.rng
    bench.configure(0, Config(kinds=[0x0F0F, 0x3C3C],
                              slots=[[Slot(500, PHOTON, 4), Slot(300, ELECTRON, 4),
                                      Slot(700, HADRON, 4)],
                                     [Slot(0, ELECTRON, 4), Slot(0, PHOTON, 3),
                                      Slot(0, HADRON, 4)]]))
    bench.series(2, [random_sources(rng, 1, flags_high=4) for _ in range(150)])
    await bench.run()
    results = bench.finish()
    assert len(results) == 150


# ----------------------------------------------------------------------------
# Directed crossings
# ----------------------------------------------------------------------------
@cocotb.test()
async def all_inputs_equal(dut):
    """128 equal inputs pick the lowest addresses, at 1 and at 1023."""
    seed = seed_of("topn_tests", "all_inputs_equal")
    bench = Bench(dut, seed, same_banks(0x00F0, [Slot(0, PHOTON, 4), Slot(0, ELECTRON, 4),
                                                Slot(0, HADRON, 4)]))
    start = 1
    for et in (1, 517, ET_MAX):
        for flags in (FLAG_PHOTON, FLAG_ELECTRON, FLAG_PHOTON | FLAG_ELECTRON):
            # addresses fall as lanes and blocks rise to catch an order on the address field
            sources = [[word(et, 63 - (lane * 8 + block) % 64, flags, (lane * 8 + block) ^ 0xA5)
                        for block in range(8)] for lane in range(NUM_SOURCES)]
            bench.add(start, sources, label=f"et {et} flags {flags}")
            start += CROSSING_CYCLES
    await bench.run()
    results = bench.finish()
    photons = results[0].selected[0]
    assert [(e.lane, e.block) for e in photons] == [(0, 0), (0, 1), (0, 2), (0, 3)]
    hadrons = results[0].selected[2]
    assert [(e.lane, e.block) for e in hadrons] == [(4, 0), (4, 1), (4, 2), (4, 3)]


@cocotb.test()
async def ties_at_threshold(dut):
    """Equal ETs at the threshold across lanes, blocks and addresses."""
    seed = seed_of("topn_tests", "ties_at_threshold")
    bench = Bench(dut, seed, same_banks(0, [Slot(99, PHOTON, 4), Slot(99, ELECTRON, 3),
                                           Slot(99, PHOTON, 2)]))
    rng = bench.rng
    start = 1
    for case in range(24):
        sources = [[word(int(rng.integers(0, 100)), int(rng.integers(0, 64)),
                         int(rng.integers(0, 4))) for _ in range(8)] for _ in range(16)]
        tied = rng.choice(128, size=int(rng.integers(2, 9)), replace=False)
        above = rng.choice(128, size=int(rng.integers(0, 4)), replace=False)
        level = int(rng.integers(100, 1000))
        flags = int(rng.choice([FLAG_PHOTON, FLAG_ELECTRON]))
        for index in tied:
            lane, block = divmod(int(index), 8)
            sources[lane][block] = word(level, int(rng.integers(0, 64)), flags,
                                        int(rng.integers(0, 1 << OFFSET_BITS)))
        for index in above:
            lane, block = divmod(int(index), 8)
            sources[lane][block] = word(level + int(rng.integers(1, 24)), 0, flags)
        bench.add(start, sources, label=f"tie case {case}")
        start += CROSSING_CYCLES

    # one pair in the same lane and one pair in the same block across lanes
    pairs = filled(0)
    pairs[7][3] = word(400, 60, FLAG_PHOTON)
    pairs[7][2] = word(400, 61, FLAG_PHOTON)
    pairs[2][5] = word(400, 62, FLAG_PHOTON)
    pairs[9][5] = word(400, 1, FLAG_PHOTON)
    pairs[0][7] = word(400, 63, FLAG_PHOTON)
    bench.add(start, pairs, label="pairs")
    await bench.run()
    results = bench.finish()
    assert [(e.lane, e.block) for e in results[-1].selected[0]] == [(0, 7), (2, 5), (7, 2), (7, 3)]
    assert [(e.lane, e.block) for e in results[-1].selected[2]] == [(0, 7), (2, 5)]


@cocotb.test()
async def counts_and_shortfall(dut):
    """COUNT 0 to 4, and fewer eligible inputs than COUNT."""
    seed = seed_of("topn_tests", "counts_and_shortfall")
    bench = Bench(dut, seed)
    rng = bench.rng
    for count in range(5):
        slots = [Slot(50, PHOTON, count), Slot(50, ELECTRON, 4 - count), Slot(50, HADRON, count)]
        start = bench.drained()
        bench.configure(start, same_banks(0xC000, slots))
        start += 1
        for eligible in (0, 1, 3, 4, 9):
            sources = filled(word(50, 5, FLAG_PHOTON))
            for lane in (14, 15):
                sources[lane] = [word(int(rng.integers(0, 51)), 3, 3)] * 8
            chosen = rng.choice(112, size=eligible, replace=False)
            for index in chosen:
                lane, block = divmod(int(index), 8)
                sources[lane][block] = word(int(rng.integers(51, 1024)), int(rng.integers(0, 64)),
                                            FLAG_PHOTON)
            for index in rng.choice(16, size=min(eligible, 16), replace=False):
                sources[14 + int(index) // 8][int(index) % 8] = word(int(rng.integers(51, 1024)),
                                                                    7, 0)
            bench.add(start, sources, epoch=int(rng.integers(0, 16)),
                      label=f"count {count} eligible {eligible}")
            start += CROSSING_CYCLES
    await bench.run()
    results = bench.finish()
    assert all(len(r.selected[0]) == min(r.eligible[0], int(i // 5)) for i, r in enumerate(results))


@cocotb.test()
async def minimum_et_boundary(dut):
    """ET equal to MIN_ET is not eligible, MIN_ET + 1 is, at MIN_ET 0, 1, 512, 1022 and 1023."""
    seed = seed_of("topn_tests", "minimum_et_boundary")
    bench = Bench(dut, seed)
    for min_et in (0, 1, 512, 1022, ET_MAX):
        slots = [Slot(min_et, PHOTON, 4), Slot(min_et, ELECTRON, 4), Slot(min_et, HADRON, 4)]
        start = bench.drained()
        bench.configure(start, same_banks(0x8000, slots))
        start += 1
        for offset in (0, 1):
            level = min(min_et + offset, ET_MAX)
            sources = filled(word(max(min_et - 1, 0), 9, FLAG_PHOTON))
            sources[3][4] = word(level, 33, FLAG_PHOTON)
            sources[8][1] = word(level, 34, FLAG_ELECTRON)
            sources[15][6] = word(level, 35, 0)
            bench.add(start, sources, label=f"min {min_et} et {level}")
            start += CROSSING_CYCLES
    await bench.run()
    results = bench.finish()
    for index, result in enumerate(results):
        min_et = (0, 1, 512, 1022, ET_MAX)[index // 2]
        over = index % 2 and min_et < ET_MAX
        assert result.eligible[1] == int(over) and result.eligible[2] == int(over)


@cocotb.test()
async def saturated_inputs(dut):
    """All 128 inputs at 1023 in every type."""
    seed = seed_of("topn_tests", "saturated_inputs")
    bench = Bench(dut, seed)
    for kind, flags in ((0, FLAG_PHOTON), (0, FLAG_ELECTRON), (0xFFFF, 0), (0x5555, 3)):
        slots = [Slot(1022, PHOTON, 4), Slot(0, ELECTRON, 4), Slot(500, HADRON, 4)]
        start = bench.drained()
        bench.configure(start, same_banks(kind, slots))
        bench.add(start + 1, filled(word(ET_MAX, 63, flags)), label=f"kind {kind:04x}")
    await bench.run()
    bench.finish()


@cocotb.test()
async def types_per_slot(dut):
    """One slot per type, then two slots of one type with different counts and thresholds."""
    seed = seed_of("topn_tests", "types_per_slot")
    bench = Bench(dut, seed)
    rng = bench.rng
    plans = [[Slot(100, PHOTON, 4), Slot(100, ELECTRON, 4), Slot(100, HADRON, 4)],
             [Slot(100, HADRON, 4), Slot(100, PHOTON, 4), Slot(100, ELECTRON, 4)],
             [Slot(200, ELECTRON, 4), Slot(600, ELECTRON, 2), Slot(0, PHOTON, 1)],
             [Slot(300, PHOTON, 3), Slot(300, PHOTON, 4), Slot(300, PHOTON, 2)],
             [Slot(0, HADRON, 1), Slot(900, HADRON, 4), Slot(450, HADRON, 3)]]
    for index, slots in enumerate(plans):
        start = bench.drained()
        bench.configure(start, Config(kinds=[0x0C30, 0x8001], slots=[slots, slots[::-1]]))
        start += 1
        for _ in range(8):
            bench.add(start, random_sources(rng), label=f"plan {index}")
            start += CROSSING_CYCLES
    await bench.run()
    bench.finish()


@cocotb.test()
async def inactive_bank_changes(dut):
    """The bank that a crossing does not use changes every cycle without effect."""
    seed = seed_of("topn_tests", "inactive_bank_changes")
    bench = Bench(dut, seed)
    rng = bench.rng
    steady = [Slot(150, PHOTON, 4), Slot(150, ELECTRON, 4), Slot(150, HADRON, 4)]
    start = 2
    for bank in (0, 1):
        first = start
        for _ in range(20):
            bench.add(start, random_sources(rng), epoch=int(rng.integers(0, 8)) * 2 + bank)
            start += CROSSING_CYCLES
        for cycle in range(first - 1, start + LATENCY + 1):
            other = Config(kinds=[0, 0], slots=[[], []])
            other.kinds[bank] = 0x0F00
            other.slots[bank] = steady
            other.kinds[1 - bank] = int(rng.integers(0, 1 << 16))
            other.slots[1 - bank] = random_slots(rng)
            bench.configure(cycle, other)
        start += LATENCY + 5
    await bench.run()
    bench.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-crossing, then a crossing in the first cycle after reset."""
    seed = seed_of("topn_tests", "reset_under_traffic")
    bench = Bench(dut, seed, same_banks(0x00FF, [Slot(10, PHOTON, 4), Slot(10, ELECTRON, 4),
                                                Slot(10, HADRON, 4)]))
    rng = bench.rng
    bench.series(3, [random_sources(rng) for _ in range(6)])
    bench.reset_at(60, 3)
    bench.series(63, [random_sources(rng) for _ in range(11)])
    bench.reset_at(170, 3)
    bench.series(173, [random_sources(rng, 1) for _ in range(4)])
    await bench.run()
    results = bench.finish()
    assert len(results) == len(bench.crossings) - 6


@cocotb.test()
async def quiet_after_reset(dut):
    """From random initial state, no pulse before the first crossing and none after the last."""
    seed = seed_of("topn_tests", "quiet_after_reset")
    bench = Bench(dut, seed, same_banks(0, [Slot(0, PHOTON, 4)] * 3))
    bench.add(150, random_sources(bench.rng), label="single")
    await bench.run(tail=150)
    bench.finish()
    assert [pulse.cycle for pulse in bench.pulses] == [150 + LATENCY]


# ----------------------------------------------------------------------------
# Offset words
# ----------------------------------------------------------------------------
@cocotb.test()
async def offsets_per_slot(dut):
    """Offsets of every slot full, partly full and empty, with bits 31:26 of every input set."""
    seed = seed_of("topn_tests", "offsets_per_slot")
    bench = Bench(dut, seed)
    rng = bench.rng
    plans = [[Slot(100, PHOTON, 4), Slot(100, ELECTRON, 4), Slot(100, HADRON, 4)],
             [Slot(50, HADRON, 3), Slot(50, PHOTON, 2), Slot(50, ELECTRON, 1)],
             [Slot(0, PHOTON, 0), Slot(0, PHOTON, 4), Slot(700, PHOTON, 3)]]
    for index, slots in enumerate(plans):
        start = bench.drained()
        bench.configure(start, same_banks(0xF00C, slots))
        start += 1
        for _ in range(6):
            bench.add(start, random_sources(rng, junk=True), label=f"plan {index} full")
            start += CROSSING_CYCLES
        for _ in range(6):
            bench.add(start, random_sources(rng, zero=0.97, junk=True),
                      label=f"plan {index} sparse")
            start += CROSSING_CYCLES

        # every offset bit set, one to three candidates per slot
        sources = filled(word(0, 0, FLAG_PHOTON, 0xFF) | 0x3F << 26)
        for lane, block, flags in ((0, 1, FLAG_PHOTON), (1, 6, FLAG_ELECTRON),
                                   (1, 7, FLAG_ELECTRON), (2, 2, 0), (3, 0, 0), (3, 5, 0)):
            sources[lane][block] = word(800 - lane, lane, flags, 0xFF) | 0x3F << 26
        bench.add(start, sources, label=f"plan {index} all ones")
    await bench.run()
    results = bench.finish()

    # the stimulus must fill each offset word completely, partly and not at all
    for slot in range(3):
        words = [(len(r.selected[slot]), r.max_words[4 + slot]) for r in results]
        assert any(picked == 4 and value >> 24 for picked, value in words)
        assert any(0 < picked < 4 and value for picked, value in words)
        assert any(picked == 0 for picked, value in words)
    assert all(r.max_words[7] == 0 for r in results)


@cocotb.test()
async def restart_cuts_crossing(dut):
    """A crossing that starts 1 to 9 cycles after the last, as after a restart, and the
    crossings after it come out whole with their offsets. The cut crossing keeps its header."""
    seed = seed_of("topn_tests", "restart_cuts_crossing")
    bench = Bench(dut, seed, same_banks(0x0F00, [Slot(200, PHOTON, 4), Slot(100, ELECTRON, 3),
                                                Slot(300, HADRON, 4)]))
    rng = bench.rng
    start = 2
    for gap in range(1, CROSSING_CYCLES):
        bench.add(start, random_sources(rng, junk=True), label="cut")
        start += gap
        bench.add(start, random_sources(rng, junk=True), label=f"after {gap}", early=True)
        start = bench.series(start + CROSSING_CYCLES, [random_sources(rng) for _ in range(2)])
    await bench.run()
    bench.finish()
    assert sum(crossing.cut for crossing in bench.crossings) == CROSSING_CYCLES - 1


# ----------------------------------------------------------------------------
# Neutral-pion slots
# ----------------------------------------------------------------------------
# Directed cases keep to lanes 0 to 3, so they also run at four sources.
def pion_words(result, slot: int) -> List[int]:
    words = result.cand_words[4 * slot:4 * slot + 4] if slot < 2 else result.max_words[0:4]
    return [value for value in words if value]


def places(entries) -> list:
    return [(entry.lane, entry.block) for entry in entries]


@cocotb.test()
async def pion_random_crossings(dut):
    """Random crossings with tagged leads and slots of all four types, banks changed between
    segments."""
    seed = seed_of("topn_tests", "pion_random_crossings")
    bench = Bench(dut, seed)
    rng = bench.rng
    for segment in range(6):
        config = Config(kinds=[int(rng.integers(0, 1 << 16)) for _ in range(2)],
                        slots=[random_slots(rng, types=4), random_slots(rng, 300, 300, types=4)])
        if segment % 3 == 2:
            config.slots = [[Slot(int(rng.integers(0, 1024)), PION, int(rng.integers(0, 5)))
                             for _ in range(3)] for _ in range(2)]
        start = bench.drained()
        bench.configure(start, config)
        bench.series(start + 1, [tag_leads(rng, sources) for sources in random_mix(rng, 40)])
    await bench.run()
    results = bench.finish()

    pion_results = [(len(r.selected[s]), r.eligible[s]) for r in results for s in range(3)
                    if r.selected[s] and r.selected[s][0].ptype == PION]
    assert any(picked == 4 < eligible for picked, eligible in pion_results)
    assert any(0 < eligible < 4 and picked == eligible for picked, eligible in pion_results)


@cocotb.test()
async def pion_consecutive_crossings(dut):
    """Type-3 slots on crossings ten cycles apart whose leads and partners differ, every
    candidate word compared."""
    seed = seed_of("topn_tests", "pion_consecutive_crossings")
    slots = [Slot(300, PION, 1), Slot(0, PION, 4), Slot(100, PHOTON, 4)]
    bench = Bench(dut, seed, Config(kinds=[0, 0x0004],
                                    slots=[slots, [Slot(0, PION, 4), Slot(200, PION, 2),
                                                   Slot(0, HADRON, 4)]]))
    rng = bench.rng

    # lead of 400 naming a partner of 250, then other leads and partners
    first = filled(0)
    first[2][0] = lead(word(400, 17, FLAG_PHOTON, 0x3C), 3)
    first[2][3] = word(250, 9, FLAG_PHOTON)
    second = filled(0)
    second[1][5] = lead(word(200, 40, FLAG_PHOTON, 0xC3), 7)
    second[1][7] = word(320, 2, FLAG_PHOTON)
    second[2][3] = word(260, 9, FLAG_PHOTON)
    crossings = [first, second]
    while len(crossings) < 80:
        sources = tag_leads(rng, random_sources(rng, 0, 600, zero=0.3))
        lane = int(rng.integers(0, 4))
        block = int(rng.integers(0, NUM_BLOCKS))
        sources[lane][block] = lead(word(int(rng.integers(1, 600)), block, FLAG_PHOTON),
                                    int(rng.integers(0, NUM_BLOCKS)))
        crossings.append(sources)
    bench.series(3, crossings, epoch=0)
    bench.series(bench.drained() + 1, crossings[:20], epoch=1)
    await bench.run()
    results = bench.finish()

    assert pion_words(results[0], 0) == [650 << 22 | PION << 20 | 2 << 16 | 0 << 13 | 17 << 7
                                         | (bench.crossings[0].bx & 0x7F)]
    assert results[0].max_words[4] == 0x3C
    assert places(results[1].selected[0]) == [(1, 5)] and results[1].selected[0][0].et == 520
    for earlier, later in zip(results[:80], results[1:80]):
        assert pion_words(later, 1), "a crossing without a type-3 candidate"
        assert pion_words(earlier, 1) != pion_words(later, 1)


@cocotb.test()
async def pion_pair_saturation(dut):
    """Pair ETs of 700 + 700, 512 + 512, 1023 + 1023 saturate at 1023, 512 + 511 reaches it."""
    seed = seed_of("topn_tests", "pion_pair_saturation")
    bench = Bench(dut, seed, same_banks(0, [Slot(1022, PION, 4), Slot(0, PION, 4),
                                           Slot(1000, PHOTON, 4)]))
    sources = filled(word(3, 1, FLAG_PHOTON))
    sources[0][1] = lead(word(700, 11, FLAG_PHOTON, 0x11), 4)
    sources[0][4] = lead(word(700, 12, FLAG_PHOTON, 0x22), 1)
    sources[1][2] = lead(word(512, 13, 0, 0x33), 6)
    sources[1][6] = word(511, 14, FLAG_PHOTON)
    sources[1][3] = lead(word(512, 15, FLAG_ELECTRON, 0x44), 5)
    sources[1][5] = word(512, 16, FLAG_ELECTRON)
    sources[2][7] = lead(word(ET_MAX, 17, FLAG_PHOTON, 0x55), 7)
    sources[3][0] = lead(word(1022, 18, FLAG_PHOTON), 2)
    sources[3][2] = word(0, 19, FLAG_PHOTON)
    sources[3][5] = lead(word(0, 20, FLAG_PHOTON), 6)
    sources[3][6] = word(1, 21, FLAG_PHOTON)
    bench.add(2, sources, label="saturation")

    alone = filled(0)
    alone[2][3] = lead(word(700, 5, FLAG_PHOTON), 6)
    alone[2][6] = word(700, 6, FLAG_PHOTON)
    alone[0][0] = lead(word(0, 7, FLAG_PHOTON), 1)
    bench.add(12, alone, label="700 + 700 alone, pair ET 0 beside it")
    await bench.run()
    results = bench.finish()

    assert places(results[0].selected[0]) == [(0, 1), (0, 4), (1, 2), (1, 3)]
    assert all(entry.et == ET_MAX for entry in results[0].selected[0])
    assert results[0].eligible[0] == 5 and results[0].eligible[1] == 7
    assert places(results[1].selected[1]) == [(2, 3)] and results[1].selected[1][0].et == ET_MAX


@cocotb.test()
async def pion_beside_photon(dut):
    """Photon and neutral-pion slots select from the same inputs, and a lead's type does not
    depend on its flags."""
    seed = seed_of("topn_tests", "pion_beside_photon")
    bench = Bench(dut, seed, Config(kinds=[0, 0x000A],
                                    slots=[[Slot(100, PHOTON, 4), Slot(100, PION, 4),
                                            Slot(100, PION, 2)],
                                           [Slot(50, PION, 3), Slot(50, ELECTRON, 4),
                                            Slot(50, PHOTON, 4)]]))
    rng = bench.rng
    crossings = []
    for _ in range(40):
        sources = random_sources(rng, 0, 500, flags_high=2, zero=0.5)
        for lane in range(4):
            for block in rng.choice(NUM_BLOCKS, size=2, replace=False):
                flags = int(rng.choice([FLAG_PHOTON, FLAG_PHOTON, FLAG_ELECTRON, 0]))
                sources[lane][block] = lead(word(int(rng.integers(100, 700)), int(block), flags,
                                                 int(rng.integers(0, 256))),
                                            int(rng.integers(0, NUM_BLOCKS)))
        crossings.append(sources)
    start = bench.series(2, crossings, epoch=0)
    bench.series(start, crossings, epoch=1)
    await bench.run()
    results = bench.finish()

    shared = [set(places(r.selected[0])) & set(places(r.selected[1])) for r in results[:40]]
    assert sum(bool(both) for both in shared) > 10


@cocotb.test()
async def pion_counts_and_ties(dut):
    """COUNT 0 to 4 on type-3 slots, fewer leads than COUNT, and pair ETs tied at the cut."""
    seed = seed_of("topn_tests", "pion_counts_and_ties")
    bench = Bench(dut, seed)
    rng = bench.rng
    for count in range(5):
        slots = [Slot(200, PION, count), Slot(200, PION, 4 - count), Slot(200, PHOTON, count)]
        start = bench.drained()
        bench.configure(start, same_banks(0, slots))
        start += 1
        for eligible in (0, 1, 3, 4, 9):
            sources = filled(word(100, 5, FLAG_PHOTON))
            chosen = rng.choice(32, size=eligible, replace=False)
            for index in chosen:
                lane, block = divmod(int(index), NUM_BLOCKS)
                sources[lane][block] = lead(word(int(rng.integers(101, 924)), 3, FLAG_PHOTON),
                                            int(rng.integers(0, NUM_BLOCKS)))
            # leads at the MIN_ET boundary: 100 + 100 is not above 200
            for index in rng.choice(32, size=3, replace=False):
                lane, block = divmod(int(index), NUM_BLOCKS)
                if sources[lane][block] >> 26 & 1:
                    continue
                partner = int(rng.choice([b for b in range(NUM_BLOCKS)
                                          if not sources[lane][b] >> 26 & 1]))
                sources[lane][block] = lead(word(100, 4, FLAG_PHOTON), partner)
            bench.add(start, sources, label=f"count {count} eligible {eligible}")
            start += CROSSING_CYCLES

        # six pairs of 500 from different ETs and one of 501
        sources = filled(word(0, 0, FLAG_PHOTON))
        for lane, block, et, partner, partner_et in ((3, 6, 250, 6, 0), (0, 2, 300, 5, 200),
                                                     (2, 1, 400, 0, 100), (1, 7, 499, 3, 1),
                                                     (1, 0, 250, 4, 250), (2, 4, 100, 3, 400)):
            sources[lane][block] = lead(word(et, block, FLAG_PHOTON), partner)
            if partner != block:
                sources[lane][partner] = word(partner_et, 9, FLAG_PHOTON)
        sources[3][2] = lead(word(1, 1, FLAG_PHOTON), 4)
        sources[3][4] = word(500, 2, FLAG_PHOTON)
        bench.add(start, sources, label=f"count {count} ties")
    await bench.run()
    results = bench.finish()

    for index, result in enumerate(results):
        count = index // 6
        assert len(result.selected[0]) == min(result.eligible[0], count)
        assert len(result.selected[1]) == min(result.eligible[1], 4 - count)
    ties = results[6 * 4 + 5]
    assert places(ties.selected[0]) == [(3, 2), (0, 2), (1, 0), (1, 7)]
    assert [entry.et for entry in ties.selected[0]] == [501, 500, 500, 500]


@cocotb.test()
async def pion_two_leads_per_sender(dut):
    """A sender that tags two or three leads in one crossing gives an input for each."""
    seed = seed_of("topn_tests", "pion_two_leads_per_sender")
    bench = Bench(dut, seed, same_banks(0, [Slot(0, PION, 4), Slot(350, PION, 4),
                                           Slot(0, PHOTON, 4)]))
    rng = bench.rng
    sources = filled(0)
    sources[1][2] = lead(word(300, 21, FLAG_PHOTON, 0x12), 5)
    sources[1][5] = lead(word(200, 22, FLAG_PHOTON, 0x34), 2)
    sources[3][0] = lead(word(400, 23, FLAG_PHOTON, 0x56), 7)
    sources[3][1] = lead(word(350, 24, FLAG_PHOTON, 0x78), 7)
    sources[3][2] = lead(word(300, 25, FLAG_PHOTON, 0x9A), 7)
    sources[3][7] = word(100, 26, FLAG_PHOTON)
    bench.add(2, sources, label="two and three leads")
    start = 12
    for _ in range(20):
        bench.add(start, tag_leads(rng, random_sources(rng, 0, 600), most=8))
        start += CROSSING_CYCLES
    await bench.run()
    results = bench.finish()

    assert places(results[0].selected[0]) == [(1, 2), (1, 5), (3, 0), (3, 1)]
    assert [entry.et for entry in results[0].selected[0]] == [500, 500, 500, 450]
    assert places(results[0].selected[1]) == [(1, 2), (1, 5), (3, 0), (3, 1)]
    assert results[0].max_words[4] == 0x78563412


@cocotb.test()
async def pion_block7(dut):
    """Partners in block 7 and leads in block 7, with block 7 changing every crossing."""
    seed = seed_of("topn_tests", "pion_block7")
    bench = Bench(dut, seed, Config(kinds=[0, 0],
                                    slots=[[Slot(0, PION, 4), Slot(0, PION, 2),
                                            Slot(0, PHOTON, 4)],
                                           [Slot(100, PION, 4), Slot(0, PHOTON, 1),
                                            Slot(0, PION, 4)]]))
    rng = bench.rng
    crossings = []
    for index in range(60):
        sources = filled(0)
        for lane in range(4):
            block7 = int(rng.integers(1, 1024))
            case = (index + lane) % 4
            if case == 0:
                sources[lane][2] = lead(word(int(rng.integers(0, 512)), 2, FLAG_PHOTON), 7)
                sources[lane][7] = word(block7, 7, FLAG_PHOTON)
            elif case == 1:
                sources[lane][7] = lead(word(block7, 7, FLAG_PHOTON),
                                        int(rng.integers(0, NUM_BLOCKS - 1)))
                for block in range(NUM_BLOCKS - 1):
                    sources[lane][block] = word(int(rng.integers(0, 1024)), block, FLAG_PHOTON)
            elif case == 2:
                sources[lane][7] = lead(word(block7, 7, FLAG_PHOTON), 7)
            else:
                sources[lane][0] = lead(word(int(rng.integers(0, 1024)), 0, FLAG_PHOTON), 7)
                sources[lane][7] = lead(word(block7, 7, FLAG_PHOTON), 0)
        crossings.append(sources)
    start = bench.series(2, crossings, epoch=2)
    bench.series(start, crossings[:30], epoch=3)
    await bench.run()
    results = bench.finish()
    assert all(any(entry.block == 7 for entry in r.selected[0]) for r in results[:60])


@cocotb.test()
async def pion_hcal_source(dut):
    """Bit 26 on an HCAL lane gives no neutral-pion input, and the word stays a hadron."""
    seed = seed_of("topn_tests", "pion_hcal_source")
    bench = Bench(dut, seed, Config(kinds=[0x000A, 0x0005],
                                    slots=[[Slot(0, PION, 4), Slot(0, HADRON, 4),
                                            Slot(0, PHOTON, 4)],
                                           [Slot(0, HADRON, 4), Slot(0, PION, 4),
                                            Slot(0, PION, 1)]]))
    rng = bench.rng
    crossings = []
    for _ in range(20):
        sources = filled(0)
        for lane in range(4):
            high = 900 if lane % 2 else 300
            for block in range(NUM_BLOCKS):
                sources[lane][block] = lead(word(int(rng.integers(high - 200, high)), block,
                                                 FLAG_PHOTON), int(rng.integers(0, NUM_BLOCKS)))
        crossings.append(sources)
    # bank 1 makes lanes 0 and 2 HCAL, so they take the higher ETs
    start = bench.series(2, crossings, epoch=0)
    bench.series(start, [[sources[1], sources[0], sources[3], sources[2]] + sources[4:]
                         for sources in crossings], epoch=1)
    await bench.run()
    results = bench.finish()

    for result in results[:20]:
        assert result.selected[0] and all(entry.lane in (0, 2) for entry in result.selected[0])
        assert result.selected[1] and all(entry.lane in (1, 3) for entry in result.selected[1])
    for result in results[20:]:
        assert result.selected[1] and all(entry.lane in (1, 3) for entry in result.selected[1])


@cocotb.test()
async def et_bits_7_4(dut):
    """ETs and pair ETs with bits 7:4 set leave in full in every slot of every lane."""
    seed = seed_of("topn_tests", "et_bits_7_4")
    bench = Bench(dut, seed)
    rng = bench.rng
    plans = [[Slot(0, PHOTON, 4), Slot(0, PION, 4), Slot(0, HADRON, 4)],
             [Slot(0, ELECTRON, 4), Slot(0, HADRON, 4), Slot(0, PION, 4)],
             [Slot(0, PION, 4), Slot(0, PHOTON, 4), Slot(0, ELECTRON, 4)]]
    for index, slots in enumerate(plans):
        start = bench.drained()
        bench.configure(start, same_banks(0x0008, slots))
        start += 1
        for _ in range(8):
            sources = filled(0)
            for lane in range(4):
                for block in range(NUM_BLOCKS):
                    et = int(rng.integers(0, 4)) << 8 | int(rng.integers(1, 16)) << 4 \
                        | int(rng.integers(0, 16))
                    sources[lane][block] = word(et, block, int(rng.integers(1, 4)))
                # 240 and 256 to 271 give a pair ET of 496 to 511
                sources[lane][1] = lead(word(0x0F0, 1, FLAG_PHOTON), 6)
                sources[lane][6] = word(0x100 | int(rng.integers(0, 16)), 6, FLAG_PHOTON)
                sources[lane][3] = lead(word(0x0F0 | lane, 3, FLAG_ELECTRON), 3)
            bench.add(start, sources, label=f"plan {index}")
            start += CROSSING_CYCLES
    await bench.run()
    results = bench.finish()

    for slot in range(3):
        assert any(value >> 26 & 0xF for r in results for value in pion_words(r, slot))


@cocotb.test()
async def pion_restart_cuts(dut):
    """Type-3 slots when a crossing starts 1 to 9 cycles after the last: the crossings after
    it come out whole."""
    seed = seed_of("topn_tests", "pion_restart_cuts")
    bench = Bench(dut, seed, same_banks(0x0002, [Slot(200, PION, 4), Slot(100, PHOTON, 3),
                                                Slot(0, PION, 4)]))
    rng = bench.rng
    start = 2
    for gap in range(1, CROSSING_CYCLES):
        bench.add(start, tag_leads(rng, random_sources(rng)), label="cut")
        start += gap
        bench.add(start, tag_leads(rng, random_sources(rng)), label=f"after {gap}", early=True)
        start = bench.series(start + CROSSING_CYCLES,
                             [tag_leads(rng, random_sources(rng)) for _ in range(2)])
    await bench.run()
    bench.finish()
    assert sum(crossing.cut for crossing in bench.crossings) == CROSSING_CYCLES - 1


@cocotb.test()
async def pion_inactive_bank_changes(dut):
    """With type-3 slots in use, the other bank changes every cycle without effect."""
    seed = seed_of("topn_tests", "pion_inactive_bank_changes")
    bench = Bench(dut, seed)
    rng = bench.rng
    steady = [Slot(150, PION, 4), Slot(150, PHOTON, 4), Slot(300, PION, 2)]
    start = 2
    for bank in (0, 1):
        first = start
        for _ in range(20):
            bench.add(start, tag_leads(rng, random_sources(rng)),
                      epoch=int(rng.integers(0, 8)) * 2 + bank)
            start += CROSSING_CYCLES
        for cycle in range(first - 1, start + LATENCY + 1):
            other = Config(kinds=[0, 0], slots=[[], []])
            other.kinds[bank] = 0x0F04
            other.slots[bank] = steady
            other.kinds[1 - bank] = int(rng.integers(0, 1 << 16))
            other.slots[1 - bank] = random_slots(rng, types=4)
            bench.configure(cycle, other)
        start += LATENCY + 5
    await bench.run()
    bench.finish()

# ============================================================================
# pi0_tests.py : cocotb tests of epc_pi0
# ============================================================================
from dataclasses import dataclass
from typing import Dict, List, Optional, Sequence, Tuple

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_PS        = 2500
CROSSING_CYCLES = 10
PAIRS           = 4
PAIR_SPACING    = 2
BLOCKS          = 8
# pair 3 enters at offset 21 and the tag leaves at offset 25
OUT_DELAY       = 4
FIRST_START     = 10
ET_MAX          = 1023
MASS_MAX        = (1 << 31) - 1
PHOTON          = 0b01
SHOWN           = 8


# ----------------------------------------------------------------------------
# Reference tag
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Maximum:
    et: int
    addr: int = 0
    flags: int = PHOTON


@dataclass(frozen=True)
class Bank:
    enable: int = 1
    min_et: int = 0
    low: int = 0
    high: int = MASS_MAX


NONE = Maximum(0, 0, 0)


def column(block: int, addr: int) -> int:
    return 8 * (block % 2) + (addr & 7)


def row(block: int, addr: int) -> int:
    return 8 * (block // 2) + (addr >> 3)


def address(col: int, line: int) -> Tuple[int, int]:
    """Block and address of tower (col, line)."""
    return 2 * (line // 8) + col // 8, (line % 8) << 3 | col % 8


def leading_pair(blocks: Sequence[Maximum], bank: Bank) -> Optional[Tuple[int, int]]:
    """Lead and partner: photons by ET, highest first, ties to the lower block."""
    photons = [block for block, item in enumerate(blocks)
               if item.flags == PHOTON and item.et > bank.min_et]
    photons.sort(key=lambda block: (-blocks[block].et, block))
    return (photons[0], photons[1]) if len(photons) >= 2 else None


def mass(blocks: Sequence[Maximum], lead: int, partner: int) -> int:
    dcol = column(lead, blocks[lead].addr) - column(partner, blocks[partner].addr)
    drow = row(lead, blocks[lead].addr) - row(partner, blocks[partner].addr)
    return blocks[lead].et * blocks[partner].et * (dcol * dcol + drow * drow)


def expected_tag(blocks: Sequence[Maximum], bank: Bank) -> int:
    pair = leading_pair(blocks, bank)
    if not bank.enable or pair is None:
        return 0
    if not bank.low <= mass(blocks, *pair) <= bank.high:
        return 0
    return 1 << 6 | pair[0] << 3 | pair[1]


def pack(values: Sequence[int], width: int) -> int:
    mask = (1 << width) - 1
    return sum((int(value) & mask) << (width * index) for index, value in enumerate(values))


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
@dataclass
class Crossing:
    start: int
    blocks: List[Maximum]
    bank: int
    config: Bank
    pairs: int = PAIRS
    label: str = ""

    @property
    def out_cycle(self) -> int:
        return self.start + PAIR_SPACING * (PAIRS - 1) + OUT_DELAY

    @property
    def tag(self) -> int:
        return expected_tag(self.blocks, self.config)


def random_maximum(rng, photon_share: float = 0.6, et_high: int = ET_MAX) -> Maximum:
    flags = PHOTON if rng.random() < photon_share else int(rng.choice([0, 2, 3]))
    return Maximum(int(rng.integers(0, et_high + 1)), int(rng.integers(0, 64)), flags)


def random_bank(rng) -> Bank:
    low, high = sorted(int(value) for value in rng.integers(0, MASS_MAX + 1, size=2))
    return Bank(int(rng.integers(0, 2)), int(rng.integers(0, ET_MAX + 1)), low, high)


def placed(items: Dict[int, Maximum]) -> List[Maximum]:
    """Eight maxima, the given blocks filled and the others without flags."""
    return [items.get(block, NONE) for block in range(BLOCKS)]


class Bench:
    """Crossings laid out per cycle before the run, tags recorded per cycle.

    Cycle ``t`` is the period after rising edge ``t`` of the run, and inputs
    of cycle ``t`` are sampled at edge ``t + 1``. A crossing's bank holds its
    registers from its first pair to the cycle before its tag, as a commit
    guarantees. Every other bank value, and the pair inputs of cycles without
    a pair, change to random values every cycle to show that they are not
    read.
    """

    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.crossings: List[Crossing] = []
        self.pairs: Dict[int, Tuple[Crossing, int]] = {}
        self.claims: Dict[Tuple[int, int], Bank] = {}
        self.low: set = set()
        self.outputs: Dict[int, int] = {}
        self.errors: List[str] = []

    def add(self, start: int, blocks: Sequence[Maximum], bank: int, config: Bank,
            pairs: int = PAIRS, label: str = "") -> Crossing:
        if len(blocks) != BLOCKS:
            raise ValueError(f"{len(blocks)} maxima in a crossing")
        crossing = Crossing(start, list(blocks), bank, config, pairs, label)
        for pair in range(pairs):
            cycle = start + PAIR_SPACING * pair
            if any(near in self.pairs for near in (cycle - 1, cycle, cycle + 1)):
                raise ValueError(f"pair at {cycle} closer than two cycles to another")
            self.pairs[cycle] = (crossing, pair)
        last = start + PAIR_SPACING * (pairs - 1)
        if pairs == PAIRS:
            last = crossing.out_cycle - 1
        for cycle in range(start, last + 1):
            held = self.claims.setdefault((cycle, bank), config)
            if held != config:
                raise ValueError(f"bank {bank} held with other values in cycle {cycle}")
        self.crossings.append(crossing)
        return crossing

    def next_start(self) -> int:
        if not self.crossings:
            return FIRST_START
        return self.crossings[-1].start + CROSSING_CYCLES

    def reset_at(self, cycle: int, length: int = 3):
        self.low.update(range(cycle, cycle + length))

    def drive_config(self, cycle: int):
        rng = self.rng
        banks = [self.claims.get((cycle, bank)) or random_bank(rng) for bank in (0, 1)]
        self.dut.cfg_pi0_enable_i.value = pack([bank.enable for bank in banks], 1)
        self.dut.cfg_pi0_min_et_i.value = pack([bank.min_et for bank in banks], 10)
        self.dut.cfg_pi0_mass_lo_i.value = pack([bank.low for bank in banks], 31)
        self.dut.cfg_pi0_mass_hi_i.value = pack([bank.high for bank in banks], 31)

    def drive_pair(self, cycle: int):
        dut = self.dut
        rng = self.rng
        entry = self.pairs.get(cycle)
        if entry is None:
            dut.pid_pair_valid_i.value = 0
            dut.pid_pair_i.value = int(rng.integers(0, 4))
            dut.pid_pair_bank_i.value = int(rng.integers(0, 2))
            dut.pid_pair_et_i.value = int(rng.integers(0, 1 << 20))
            dut.pid_pair_addr_i.value = int(rng.integers(0, 1 << 12))
            dut.pid_pair_flags_i.value = int(rng.integers(0, 16))
            return
        crossing, pair = entry
        items = crossing.blocks[2 * pair:2 * pair + 2]
        dut.pid_pair_valid_i.value = 1
        dut.pid_pair_i.value = pair
        dut.pid_pair_bank_i.value = crossing.bank
        dut.pid_pair_et_i.value = pack([item.et for item in items], 10)
        dut.pid_pair_addr_i.value = pack([item.addr for item in items], 6)
        dut.pid_pair_flags_i.value = pack([item.flags for item in items], 2)

    async def run(self, tail: int = 20):
        dut = self.dut
        last = max([*self.pairs, 0]) + tail

        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.rst_n.value = 0
        self.drive_pair(-1)
        self.drive_config(-1)
        await RisingEdge(dut.clk)
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.pi0_valid_o.value) or int(dut.pi0_tag_o.value):
                self.errors.append("pi0_valid_o or pi0_tag_o set in reset")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        for cycle in range(last):
            await RisingEdge(dut.clk)
            dut.rst_n.value = 0 if cycle in self.low else 1
            self.drive_pair(cycle)
            self.drive_config(cycle)
            await ReadOnly()
            if int(dut.pi0_valid_o.value):
                self.outputs[cycle] = int(dut.pi0_tag_o.value)
        await RisingEdge(dut.clk)

    def check(self) -> Tuple[int, int]:
        """Compares every tag. Returns the crossings checked and those tagged."""
        wanted = {}
        for crossing in self.crossings:
            if crossing.pairs < PAIRS:
                continue
            if any(crossing.start <= cycle <= crossing.out_cycle for cycle in self.low):
                continue
            wanted[crossing.out_cycle] = crossing

        for cycle, crossing in sorted(wanted.items()):
            want = crossing.tag
            name = f"crossing at {crossing.start} {crossing.label}"
            if cycle not in self.outputs:
                self.errors.append(f"{name}: no pi0_valid_o in cycle {cycle}")
            elif self.outputs[cycle] != want:
                pair = leading_pair(crossing.blocks, crossing.config)
                detail = f", M {mass(crossing.blocks, *pair)}" if pair else ""
                self.errors.append(f"{name}: tag {self.outputs[cycle]:02x}, expected {want:02x}"
                                   f" (pair {pair}{detail}, bank {crossing.bank} "
                                   f"{crossing.config}, maxima {crossing.blocks})")
        extra = sorted(set(self.outputs) - set(wanted))
        if extra:
            self.errors.append(f"pi0_valid_o in unexpected cycles {extra[:SHOWN]}")
        tagged = sum(1 for crossing in wanted.values() if crossing.tag)
        return len(wanted), tagged

    def finish(self, minimum: int = 1, tagged: int = 0, untagged: int = 0):
        checked, seen_tagged = self.check()
        for text in self.errors[:SHOWN]:
            self.dut._log.error(text)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert checked >= minimum, f"only {checked} crossings checked, expected {minimum}"
        assert seen_tagged >= tagged, f"only {seen_tagged} tagged crossings, expected {tagged}"
        assert checked - seen_tagged >= untagged, (
            f"only {checked - seen_tagged} untagged crossings, expected {untagged}")
        self.dut._log.info("%d crossings checked, %d tagged", checked, seen_tagged)


def photon_pair_blocks(rng, min_et: int = 0) -> List[Maximum]:
    """Two photons in two random blocks, the other maxima without flags."""
    lead, partner = (int(block) for block in rng.choice(BLOCKS, size=2, replace=False))
    ets = rng.integers(min_et + 1, ET_MAX + 1, size=2)
    return placed({lead: Maximum(int(ets[0]), int(rng.integers(0, 64))),
                   partner: Maximum(int(ets[1]), int(rng.integers(0, 64)))})


# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def worked_case(dut):
    """ET 300 at column 3, row 2 and ET 200 at column 12, row 9 give M = 7,800,000."""
    bench = Bench(dut, 1)
    blocks = placed({0: Maximum(300, 2 << 3 | 3), 3: Maximum(200, 1 << 3 | 4),
                     5: Maximum(900, 9, 0b10)})
    assert mass(blocks, 0, 3) == 7_800_000
    windows = [(7_800_000, 7_800_000, True), (7_800_001, MASS_MAX, False),
               (0, 7_799_999, False), (0, MASS_MAX, True)]
    for bank in (0, 1):
        for low, high, _ in windows:
            bench.add(bench.next_start(), blocks, bank, Bank(1, 0, low, high),
                      label=f"bank {bank} window {low} to {high}")
    assert [crossing.tag for crossing in bench.crossings] == [
        0x43 if tagged else 0 for _ in (0, 1) for _, _, tagged in windows]
    await bench.run()
    bench.finish(minimum=8, tagged=4, untagged=4)


@cocotb.test()
async def mass_boundaries(dut):
    """M at LO - 1, LO, HI and HI + 1, and a window of M alone."""
    bench = Bench(dut, 2)
    rng = bench.rng
    for index in range(200):
        min_et = int(rng.integers(0, 600))
        blocks = photon_pair_blocks(rng, min_et)
        value = mass(blocks, *leading_pair(blocks, Bank(min_et=min_et)))
        low, high = [(value + 1, MASS_MAX), (value, MASS_MAX), (0, value), (0, value - 1),
                     (value, value)][index % 5]
        bench.add(bench.next_start(), blocks, int(rng.integers(0, 2)),
                  Bank(1, min_et, low, high), label=f"M {value} in {low} to {high}")
    await bench.run()
    bench.finish(minimum=200, tagged=120, untagged=80)


@cocotb.test()
async def largest_separation(dut):
    """Columns 0 and 15 and rows 0 and 31, both orders of lead and partner."""
    bench = Bench(dut, 3)
    rng = bench.rng
    corners = [((0, 0), (15, 31)), ((15, 0), (0, 31)), ((0, 0), (15, 0)), ((0, 0), (0, 31)),
               ((0, 31), (15, 31)), ((15, 0), (15, 31))]
    for index in range(96):
        first, second = corners[index % len(corners)]
        if index // len(corners) % 2:
            first, second = second, first
        lead_block, lead_addr = address(*first)
        partner_block, partner_addr = address(*second)
        partner_et = int(rng.integers(1, ET_MAX))
        lead_et = int(rng.integers(partner_et + 1, ET_MAX + 1))
        blocks = placed({lead_block: Maximum(lead_et, lead_addr),
                         partner_block: Maximum(partner_et, partner_addr)})
        value = mass(blocks, lead_block, partner_block)
        distance = (first[0] - second[0]) ** 2 + (first[1] - second[1]) ** 2
        assert value == lead_et * partner_et * distance
        # the window holds M alone, so a wrapped difference misses it
        low = value if index % 3 else value + 1
        bench.add(bench.next_start(), blocks, index % 2, Bank(1, 0, low, value),
                  label=f"lead {first} partner {second}")
    await bench.run()
    bench.finish(minimum=96, tagged=64, untagged=32)


@cocotb.test()
async def equal_ets(dut):
    """Equal ETs in two or more blocks go to the lower blocks, within and across pairs."""
    bench = Bench(dut, 4)
    rng = bench.rng
    for index in range(120):
        et = int(rng.integers(1, ET_MAX + 1))
        count = int(rng.integers(2, BLOCKS + 1))
        chosen = sorted(int(block) for block in rng.choice(BLOCKS, size=count, replace=False))
        items = {block: Maximum(et, int(rng.integers(0, 64))) for block in chosen}
        if index % 3 == 1 and et < ET_MAX:
            # one higher lead, the partner decided by a tie
            items[int(rng.choice(chosen))] = Maximum(et + 1, int(rng.integers(0, 64)))
        if index % 3 == 2:
            # a higher maximum without the photon flag
            free = [block for block in range(BLOCKS) if block not in items]
            if free:
                items[int(rng.choice(free))] = Maximum(ET_MAX, 0, 0b11)
        bench.add(bench.next_start(), placed(items), index % 2, Bank(1, 0, 0, MASS_MAX),
                  label=f"{count} photons of ET {et}")
    await bench.run()
    bench.finish(minimum=120, tagged=120)


@cocotb.test()
async def many_photons(dut):
    """Three to eight photons, with ETs from a narrow range so that ties are common."""
    bench = Bench(dut, 5)
    rng = bench.rng
    for index in range(400):
        count = int(rng.integers(3, BLOCKS + 1))
        chosen = rng.choice(BLOCKS, size=count, replace=False)
        base = int(rng.integers(1, ET_MAX - 7))
        items = {int(block): Maximum(base + int(rng.integers(0, 8)), int(rng.integers(0, 64)))
                 for block in chosen}
        blocks = placed(items)
        config = Bank(1, 0, 0, MASS_MAX)
        if index % 2:
            value = mass(blocks, *leading_pair(blocks, config))
            config = Bank(1, 0, value, value)
        bench.add(bench.next_start(), blocks, int(rng.integers(0, 2)), config,
                  label=f"{count} photons")
    await bench.run()
    bench.finish(minimum=400, tagged=400)


@cocotb.test()
async def fewer_than_two(dut):
    """No photon or one photon among maxima of higher ET without the photon flag."""
    bench = Bench(dut, 6)
    rng = bench.rng
    for index in range(100):
        items = {}
        for block in range(BLOCKS):
            items[block] = Maximum(int(rng.integers(0, ET_MAX + 1)), int(rng.integers(0, 64)),
                                   int(rng.choice([0, 2, 3])))
        if index % 2:
            items[int(rng.integers(0, BLOCKS))] = Maximum(int(rng.integers(1, ET_MAX + 1)),
                                                          int(rng.integers(0, 64)))
        bench.add(bench.next_start(), placed(items), index % 2, Bank(1, 0, 0, MASS_MAX),
                  label=f"{index % 2} photon")
    await bench.run()
    bench.finish(minimum=100, untagged=100)


@cocotb.test()
async def min_et_boundary(dut):
    """ET at MIN_ET is not a photon and ET at MIN_ET + 1 is, for MIN_ET 0 to 1023."""
    bench = Bench(dut, 7)
    rng = bench.rng
    for index in range(160):
        min_et = [0, 1, 1022, 1023][index] if index < 4 else int(rng.integers(0, ET_MAX + 1))
        lead, partner, third = (int(block) for block in rng.choice(BLOCKS, size=3,
                                                                    replace=False))
        above = min(min_et + 1, ET_MAX)
        if index % 2:
            # two at MIN_ET + 1: a pair
            items = {lead: Maximum(above, int(rng.integers(0, 64))),
                     partner: Maximum(above, int(rng.integers(0, 64))),
                     third: Maximum(min_et, int(rng.integers(0, 64)))}
        else:
            # one at MIN_ET + 1 and two at MIN_ET: no pair
            items = {lead: Maximum(above, int(rng.integers(0, 64))),
                     partner: Maximum(min_et, int(rng.integers(0, 64))),
                     third: Maximum(min_et, int(rng.integers(0, 64)))}
        bench.add(bench.next_start(), placed(items), index % 2 ^ index // 2 % 2,
                  Bank(1, min_et, 0, MASS_MAX), label=f"MIN_ET {min_et}")
    await bench.run()
    # MIN_ET 1023 leaves no photon, and MIN_ET 1022 pairs at 1023
    bench.finish(minimum=160, tagged=75, untagged=80)


@cocotb.test()
async def flag_values(dut):
    """Flags 00, 10 and 11 never make a photon, whatever the ET."""
    bench = Bench(dut, 8)
    rng = bench.rng
    for index in range(120):
        flags = [0b00, 0b10, 0b11][index % 3]
        items = {int(block): Maximum(int(rng.integers(1, ET_MAX + 1)), int(rng.integers(0, 64)),
                                     flags)
                 for block in rng.choice(BLOCKS, size=int(rng.integers(2, 7)), replace=False)}
        free = [block for block in range(BLOCKS) if block not in items]
        if index % 2 and len(free) >= 2:
            # two photons of lower ET than the flagged maxima
            for block in rng.choice(free, size=2, replace=False):
                items[int(block)] = Maximum(int(rng.integers(1, 64)), int(rng.integers(0, 64)))
        bench.add(bench.next_start(), placed(items), index % 2, Bank(1, 0, 0, MASS_MAX),
                  label=f"flags {flags:02b}")
    await bench.run()
    bench.finish(minimum=120, tagged=50, untagged=60)


@cocotb.test()
async def enable_per_bank(dut):
    """ENABLE of the crossing's own bank decides, the other bank set the other way."""
    bench = Bench(dut, 9)
    rng = bench.rng
    start = FIRST_START
    for index in range(80):
        bank = index % 2
        enable = index // 2 % 2
        blocks = photon_pair_blocks(rng)
        # both banks held for the whole crossing, with the same window
        own = Bank(enable, 0, 0, MASS_MAX)
        other = Bank(1 - enable, 0, 0, MASS_MAX)
        bench.add(start, blocks, bank, own, label=f"bank {bank} ENABLE {enable}")
        for cycle in range(start, bench.crossings[-1].out_cycle):
            bench.claims[(cycle, 1 - bank)] = other
        start += 2 * CROSSING_CYCLES
    await bench.run()
    bench.finish(minimum=80, tagged=40, untagged=40)


@cocotb.test()
async def largest_mass(dut):
    """1023 x 1023 x (225 + 961) at both ends of the window."""
    bench = Bench(dut, 10)
    top = ET_MAX * ET_MAX * (15 * 15 + 31 * 31)
    assert top == 1_241_183_394 and top < MASS_MAX
    windows = [(top, top, True), (top, MASS_MAX, True), (top + 1, MASS_MAX, False),
               (0, top - 1, False), (0, MASS_MAX, True), (0, top, True)]
    # equal ETs, so the lower block leads
    for first, second in (((0, 0), (15, 31)), ((15, 0), (0, 31))):
        lead, lead_addr = address(*first)
        partner, partner_addr = address(*second)
        blocks = placed({lead: Maximum(ET_MAX, lead_addr), partner: Maximum(ET_MAX, partner_addr)})
        assert mass(blocks, lead, partner) == top
        for bank in (0, 1):
            for low, high, _ in windows:
                bench.add(bench.next_start(), blocks, bank, Bank(1, 0, low, high),
                          label=f"window {low} to {high}")
    await bench.run()
    bench.finish(minimum=24, tagged=16, untagged=8)


# ----------------------------------------------------------------------------
# Random and timeline tests
# ----------------------------------------------------------------------------
def random_crossing(rng) -> Tuple[List[Maximum], Bank]:
    """Maxima and a bank whose window is open, shut, or set around the pair's M."""
    et_high = int(rng.choice([ET_MAX, 255, 31]))
    blocks = [random_maximum(rng, float(rng.choice([0.2, 0.6, 0.9])), et_high)
              for _ in range(BLOCKS)]
    config = random_bank(rng)
    config = Bank(int(rng.random() < 0.85), int(rng.integers(0, et_high // 2 + 1)),
                  config.low, config.high)
    pair = leading_pair(blocks, config)
    choice = rng.random()
    if pair is not None and choice < 0.6:
        value = mass(blocks, *pair)

        def step() -> int:
            return int(rng.integers(-2, 3)) * int(rng.choice([1, value // 4 + 1]))

        low = max(0, value - step())
        high = min(MASS_MAX, value + step())
        config = Bank(config.enable, config.min_et, low, high)
    elif choice < 0.8:
        config = Bank(config.enable, config.min_et, 0, MASS_MAX)
    return blocks, config


@cocotb.test()
async def random_crossings(dut):
    """3,000 crossings every ten cycles on a fixed seed."""
    bench = Bench(dut, 11)
    rng = bench.rng
    for index in range(3000):
        blocks, config = random_crossing(rng)
        bench.add(bench.next_start(), blocks, int(rng.integers(0, 2)), config,
                  label=f"random {index}")
    await bench.run()
    bench.finish(minimum=3000, tagged=600, untagged=600)


@cocotb.test()
async def restarts(dut):
    """Crossings cut after any pair, and the next one started early."""
    bench = Bench(dut, 12)
    rng = bench.rng
    # fixed banks, because crossings of either bank overlap
    banks = [Bank(1, 100, 0, 40_000_000), Bank(1, 20, 1_000_000, MASS_MAX)]
    start = FIRST_START
    for index in range(400):
        pairs = int(rng.integers(1, PAIRS + 1)) if index % 3 else PAIRS
        blocks = [random_maximum(rng, 0.7) for _ in range(BLOCKS)]
        bank = int(rng.integers(0, 2))
        bench.add(start, blocks, bank, banks[bank], pairs=pairs,
                  label=f"{pairs} pairs")
        start += PAIR_SPACING * pairs + int(rng.integers(0, CROSSING_CYCLES - PAIR_SPACING))
    await bench.run()
    bench.finish(minimum=150, tagged=30, untagged=30)


@cocotb.test()
async def reset_under_traffic(dut):
    """Resets in mid-crossing drop the tag in flight and nothing else."""
    bench = Bench(dut, 13)
    rng = bench.rng
    start = FIRST_START
    for index in range(200):
        blocks, config = random_crossing(rng)
        bank = int(rng.integers(0, 2))
        if index % 10 != 5:
            bench.add(start, blocks, bank, config)
            start += CROSSING_CYCLES
            continue
        # The pairs restart after a reset, so the crossing that it cuts sends
        # no pair from the reset on. A reset after pair 3 drops the tag.
        cut = start + int(rng.integers(0, 12))
        length = int(rng.integers(1, 4))
        bench.reset_at(cut, length)
        pairs = min(PAIRS, (cut - start + 1) // PAIR_SPACING)
        if pairs:
            bench.add(start, blocks, bank, config, pairs=pairs, label="cut by reset")
        while start <= cut + length:
            start += CROSSING_CYCLES
    await bench.run()
    bench.finish(minimum=170, tagged=30, untagged=30)


@cocotb.test()
async def bank_registers(dut):
    """MIN_ET and the window of the crossing's bank, the other bank set to differ."""
    bench = Bench(dut, 14)
    rng = bench.rng
    start = FIRST_START
    for index in range(120):
        bank = int(rng.integers(0, 2))
        min_et = int(rng.integers(0, 500))
        blocks = photon_pair_blocks(rng, min_et)
        value = mass(blocks, *leading_pair(blocks, Bank(min_et=min_et)))
        if index % 2:
            own, other = Bank(1, min_et, value, value), Bank(1, min_et, value + 1, MASS_MAX)
        else:
            # the other bank's MIN_ET would make both maxima photons
            lowest = min(item.et for item in blocks if item.flags == PHOTON)
            own = Bank(1, lowest, 0, MASS_MAX)
            other = Bank(1, 0, 0, MASS_MAX)
        bench.add(start, blocks, bank, own, label=f"bank {bank}")
        for cycle in range(start, bench.crossings[-1].out_cycle):
            bench.claims[(cycle, 1 - bank)] = other
        start += 2 * CROSSING_CYCLES
    await bench.run()
    bench.finish(minimum=120, tagged=60, untagged=60)

# ============================================================================
# cluster_tests.py : cluster former and maximum finder tests
# ============================================================================
from dataclasses import dataclass, field
from typing import List

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model import cluster, showers
from tb.cases import seed_of, tower_images

CYCLES_PER_CROSSING = 10
ROW_GROUPS = 8
ROW_SLOTS = 6
MASK_SLOTS = 5
IMAGE_COLS = cluster.IMAGE_COLS
COLS = cluster.COLS
ROWS = cluster.ROWS
MAX_MISMATCHES_SHOWN = 12
RAW_W = 12
DIFF_W = 11


# ----------------------------------------------------------------------------
# Stimulus and expected values
# ----------------------------------------------------------------------------
@dataclass
class Bank:
    cluster3: int
    fraction: int


@dataclass
class Crossing:
    towers: np.ndarray
    join_right: np.ndarray
    join_up: np.ndarray
    bx: int
    epoch: int
    degraded: int
    label: str = ""
    candidates: List[tuple] = field(default_factory=list)
    pairs: List[tuple] = field(default_factory=list)


def quadrant_codes(et_2x2, qualified):
    """Quadrant code of every qualified 3x3 center."""
    codes = np.full((ROWS, COLS), 3, dtype=np.int64)
    for row, column in np.argwhere(qualified):
        x, y = cluster.anchor_of(int(column), int(row), 1, et_2x2)
        codes[row, column] = 2 * (y - row + 1) + (x - column + 1)
    return codes


def fill_expected(crossing: Crossing, bank: Bank) -> None:
    towers, join_right, join_up = crossing.towers, crossing.join_right, crossing.join_up
    et_2x2, _ = cluster.sums_2x2(towers, join_right, join_up)
    raw, dx, dy = cluster.position_terms(towers, join_right, join_up, bank.cluster3)
    if bank.cluster3:
        _, et, _ = cluster.sums_3x3(towers, join_right, join_up)
        qualified = cluster.local_maxima(towers, join_right, join_up, bank.fraction)
        codes = quadrant_codes(et_2x2, qualified)
    else:
        et = et_2x2
        qualified = np.ones((ROWS, COLS), dtype=bool)
        codes = np.full((ROWS, COLS), 3, dtype=np.int64)

    # candidates of each row group, with None where the value is not specified
    crossing.candidates = []
    for group in range(ROW_GROUPS):
        rows = slice(4 * group, 4 * group + 4)
        group_et = et[rows].flatten().tolist()
        if bank.cluster3:
            # column 0 and row 0 centers never qualify and their sums are unused
            for index in range(64):
                row, column = 4 * group + index // 16, index % 16
                if row == 0 or column == 0:
                    group_et[index] = None
        group_quad = [int(codes[4 * group + i // 16, i % 16])
                      if qualified[4 * group + i // 16, i % 16] else None
                      for i in range(64)]
        terms = [tuple(int(value) for value in cell)
                 for cell in zip(raw[rows].flatten(), dx[rows].flatten(), dy[rows].flatten())]
        crossing.candidates.append(
            (group_et, qualified[rows].flatten().astype(int).tolist(), group_quad, terms))

    # block pairs
    maxima = cluster.block_maxima(et, qualified)
    blocks = []
    for block, (block_et, address) in enumerate(maxima):
        column, row = cluster.tower_of(block, address)
        rows = slice(8 * (block // 2), 8 * (block // 2) + 8)
        columns = slice(8 * (block % 2), 8 * (block % 2) + 8)
        found = qualified[rows, columns].any()
        code = int(codes[row, column]) if found else 3
        terms = ((int(raw[row, column]), int(dx[row, column]), int(dy[row, column]))
                 if found else (0, 0, 0))
        blocks.append((block_et, address, code) + terms)
    crossing.pairs = [blocks[2 * p] + blocks[2 * p + 1] for p in range(4)]


def rows_word(towers: np.ndarray, group: int, cols: int = COLS) -> int:
    word = 0
    for slot in range(ROW_SLOTS):
        row = 4 * group - 1 + slot
        if row < 0:
            continue
        for column in range(cols + 1):
            word |= int(towers[row, column]) << ((slot * (cols + 1) + column) * 8)
    return word


def mask_word(mask: np.ndarray, group: int, cols: int = COLS) -> int:
    word = 0
    for slot in range(MASK_SLOTS):
        row = 4 * group - 1 + slot
        if row < 0:
            continue
        for column in range(cols):
            word |= int(mask[row, column]) << (slot * cols + column)
    return word


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
def field_of(value: int, index: int, width: int) -> int:
    return (value >> (index * width)) & ((1 << width) - 1)


def signed_field_of(value: int, index: int, width: int) -> int:
    field_value = field_of(value, index, width)
    return field_value - (1 << width) if field_value >> (width - 1) else field_value


class Bench:
    def __init__(self, dut, banks):
        self.dut = dut
        self.banks = banks

        # A narrower cluster former sees columns 0 to cols of the chip image,
        # column cols taking the place of the halo, and has no maximum finder.
        self.cols = len(dut.clu_qual_o) // 4
        self.blocks = self.cols == COLS
        if not 0 < self.cols <= COLS or len(dut.clu_qual_o) % 4:
            raise ValueError(f"clu_qual_o has {len(dut.clu_qual_o)} bits")
        self.cycle = 0
        self.starts = []
        self.candidates = []
        self.pairs = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        dut.rst_n.value = 0
        self.idle()
        dut.cfg_cluster3_i.value = self.banks[0].cluster3 | (self.banks[1].cluster3 << 1)
        dut.cfg_fraction_i.value = self.banks[0].fraction | (self.banks[1].fraction << 6)
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.monitor())

    def idle(self):
        dut = self.dut
        dut.twr_valid_i.value = 0
        dut.twr_idx_i.value = 0
        dut.twr_rows_i.value = 0
        dut.twr_join_right_i.value = 0
        dut.twr_join_up_i.value = 0
        dut.twr_bx_i.value = 0
        dut.twr_epoch_i.value = 0
        dut.twr_degraded_i.value = 0

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.clu_valid_o.value):
                et = int(dut.clu_et_o.value)
                qual = int(dut.clu_qual_o.value)
                quad = int(dut.clu_quad_o.value)
                raw = int(dut.clu_raw_o.value)
                dx = int(dut.clu_dx_o.value)
                dy = int(dut.clu_dy_o.value)
                count = 4 * self.cols
                self.candidates.append((
                    self.cycle,
                    int(dut.clu_idx_o.value),
                    [field_of(et, i, 10) for i in range(count)],
                    [field_of(qual, i, 1) for i in range(count)],
                    [field_of(quad, i, 2) for i in range(count)],
                    [(field_of(raw, i, RAW_W), signed_field_of(dx, i, DIFF_W),
                      signed_field_of(dy, i, DIFF_W)) for i in range(count)],
                    (int(dut.clu_bx_o.value), int(dut.clu_epoch_o.value),
                     int(dut.clu_degraded_o.value)),
                ))
            if self.blocks and int(dut.mxf_valid_o.value):
                et = int(dut.mxf_et_o.value)
                addr = int(dut.mxf_addr_o.value)
                quad = int(dut.mxf_quad_o.value)
                raw = int(dut.mxf_raw_o.value)
                dx = int(dut.mxf_dx_o.value)
                dy = int(dut.mxf_dy_o.value)
                self.pairs.append((
                    self.cycle,
                    int(dut.mxf_pair_o.value),
                    tuple(value for block in range(2) for value in (
                        field_of(et, block, 10), field_of(addr, block, 6),
                        field_of(quad, block, 2), field_of(raw, block, RAW_W),
                        signed_field_of(dx, block, DIFF_W),
                        signed_field_of(dy, block, DIFF_W))),
                    (int(dut.mxf_bx_o.value), int(dut.mxf_epoch_o.value),
                     int(dut.mxf_degraded_o.value)),
                ))

    async def drive(self, crossings: List[Crossing]):
        dut = self.dut
        for crossing in crossings:
            fill_expected(crossing, self.banks[crossing.epoch & 1])
            for offset in range(CYCLES_PER_CROSSING):
                await RisingEdge(dut.clk)
                if offset == 0:
                    self.starts.append(self.cycle)
                if offset < ROW_GROUPS:
                    dut.twr_valid_i.value = 1
                    dut.twr_idx_i.value = offset
                    dut.twr_rows_i.value = rows_word(crossing.towers, offset, self.cols)
                    dut.twr_join_right_i.value = mask_word(crossing.join_right, offset, self.cols)
                    dut.twr_join_up_i.value = mask_word(crossing.join_up, offset, self.cols)
                    dut.twr_bx_i.value = crossing.bx
                    dut.twr_epoch_i.value = crossing.epoch
                    dut.twr_degraded_i.value = crossing.degraded
                else:
                    self.idle()
        await RisingEdge(dut.clk)
        self.idle()
        await ClockCycles(dut.clk, 6 * CYCLES_PER_CROSSING)

    def check(self, crossings: List[Crossing]):
        log = self.dut._log
        errors = []

        def report(text):
            errors.append(text)
            if len(errors) <= MAX_MISMATCHES_SHOWN:
                log.error(text)

        # one candidate word per row group and one pair per block row, in order
        if len(self.candidates) != ROW_GROUPS * len(crossings):
            report(f"{len(self.candidates)} candidate words for {len(crossings)} crossings")
        if self.blocks and len(self.pairs) != 4 * len(crossings):
            report(f"{len(self.pairs)} block pairs for {len(crossings)} crossings")

        candidate_delays = set()
        pair_delays = set()
        for number, crossing in enumerate(crossings):
            tag = (crossing.bx, crossing.epoch, crossing.degraded)
            name = f"crossing {number} ({crossing.label}, bx {crossing.bx}, epoch {crossing.epoch})"

            for group in range(ROW_GROUPS):
                position = ROW_GROUPS * number + group
                if position >= len(self.candidates):
                    break
                cycle, index, et, qual, quad, terms, seen_tag = self.candidates[position]
                candidate_delays.add((group, cycle - self.starts[number]))
                want_et, want_qual, want_quad, want_terms = crossing.candidates[group]
                if index != group or seen_tag != tag:
                    report(f"{name} group {group}: index/tag seen {index} {seen_tag}, "
                           f"expected {group} {tag}")
                for seen in range(4 * self.cols):
                    row, column = divmod(seen, self.cols)
                    i = row * COLS + column
                    where = f"{name} candidate ({column}, {4 * group + row})"
                    if want_et[i] is not None and et[seen] != want_et[i]:
                        report(f"{where}: ET seen {et[seen]}, expected {want_et[i]}")
                    if qual[seen] != want_qual[i]:
                        report(f"{where}: qualified seen {qual[seen]}, expected {want_qual[i]}")
                    if want_quad[i] is not None and quad[seen] != want_quad[i]:
                        report(f"{where}: quadrant seen {quad[seen]}, expected {want_quad[i]}")
                    if terms[seen] != want_terms[i]:
                        report(f"{where}: (raw, dx, dy) seen {terms[seen]}, "
                               f"expected {want_terms[i]}")

            for pair in range(4 if self.blocks else 0):
                position = 4 * number + pair
                if position >= len(self.pairs):
                    break
                cycle, index, seen, seen_tag = self.pairs[position]
                pair_delays.add((pair, cycle - self.starts[number]))
                if index != pair or seen_tag != tag:
                    report(f"{name} pair {pair}: index/tag seen {index} {seen_tag}, "
                           f"expected {pair} {tag}")
                if seen != crossing.pairs[pair]:
                    report(f"{name} blocks {2 * pair},{2 * pair + 1} "
                           f"(ET, address, quadrant, raw, dx, dy): "
                           f"seen {seen}, expected {crossing.pairs[pair]}")

        # the same delay for every crossing
        for delays, what in ((candidate_delays, "candidate"), (pair_delays, "pair")):
            per_index = {}
            for index, delay in delays:
                per_index.setdefault(index, set()).add(delay)
            for index, values in sorted(per_index.items()):
                if len(values) != 1:
                    report(f"{what} {index} leaves at varying delays {sorted(values)}")
        if pair_delays:
            log.info("last block pair %d cycles after row group 0",
                     max(d for p, d in pair_delays if p == 3))

        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


def shifted(crossing: Crossing, first: int) -> Crossing:
    """The crossing with column ``first`` of its image moved to column 0."""
    towers = np.zeros_like(crossing.towers)
    towers[:, :IMAGE_COLS - first] = crossing.towers[:, first:]
    masks = []
    for mask in (crossing.join_right, crossing.join_up):
        moved = np.zeros_like(mask)
        moved[:, :COLS - first] = mask[:, first:]
        masks.append(moved)
    return Crossing(towers, masks[0], masks[1], bx=crossing.bx, epoch=crossing.epoch,
                    degraded=crossing.degraded, label=f"{crossing.label}, from column {first}")


async def run(dut, banks, crossings):
    bench = Bench(dut, banks)

    # a narrow former sees the left columns of every image, then the right ones
    if bench.cols < COLS:
        crossings = crossings + [shifted(crossing, COLS - bench.cols) for crossing in crossings]

    await bench.start()
    await bench.drive(crossings)
    bench.check(crossings)
    dut._log.info("%d crossings checked", len(crossings))


# ----------------------------------------------------------------------------
# Image builders
# ----------------------------------------------------------------------------
def joined():
    return showers.cell_size_masks()


def random_crossing(rng, label, masks=None, towers=None):
    if towers is None:
        towers = showers.shower_image(rng, showers=int(rng.integers(2, 12)))
    if masks is None:
        masks = showers.random_masks(rng, 0.85) if rng.random() < 0.5 else joined()
    return Crossing(towers, masks[0], masks[1], bx=int(rng.integers(0, 4096)),
                    epoch=int(rng.integers(0, 16)), degraded=int(rng.random() < 0.2),
                    label=label)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def random_showers_both_modes(dut):
    """Random showers, bank 0 in 2x2 mode and bank 1 in 3x3 mode."""
    rng = np.random.default_rng(seed_of("cluster_tests", "random_showers_both_modes"))
    banks = [Bank(0, 0), Bank(1, 24)]
    crossings = [random_crossing(rng, "random") for _ in range(160)]
    await run(dut, banks, crossings)


@cocotb.test()
async def random_masks_3x3(dut):
    """Sparse masks, so some centers have no preceding neighbour."""
    rng = np.random.default_rng(seed_of("cluster_tests", "random_masks_3x3"))
    banks = [Bank(1, 0), Bank(1, 40)]
    crossings = []
    for index in range(80):
        masks = showers.random_masks(rng, float(rng.choice([0.2, 0.5, 0.8])))
        crossings.append(random_crossing(rng, "sparse masks", masks=masks))
    await run(dut, banks, crossings)


@cocotb.test()
async def saturated_towers(dut):
    """All towers saturated, and saturated towers scattered over showers."""
    rng = np.random.default_rng(seed_of("cluster_tests", "saturated_towers"))
    banks = [Bank(0, 0), Bank(1, 63)]
    crossings = []
    for epoch in (0, 1, 2, 3):
        crossing = random_crossing(rng, "all saturated", masks=joined(),
                                   towers=showers.saturated_image())
        crossing.epoch = epoch
        crossings.append(crossing)
    for index in range(40):
        towers = showers.shower_image(rng, showers=10, max_energy=2000)
        hits = rng.integers(0, [cluster.IMAGE_ROWS, IMAGE_COLS], size=(8, 2))
        towers[hits[:, 0], hits[:, 1]] = 255
        crossings.append(random_crossing(rng, "scattered saturation", towers=towers))
    await run(dut, banks, crossings)


@cocotb.test()
async def equal_maxima_and_plateaus(dut):
    """Ties go to the lower address and a plateau gives one maximum."""
    rng = np.random.default_rng(seed_of("cluster_tests", "equal_maxima_and_plateaus"))
    crossings = []
    for label, towers in (showers.tie_images(rng, tower_images("ties"))
                          + [("empty", showers.empty_image())]):
        for epoch in (0, 1):
            crossing = random_crossing(rng, label, masks=joined(), towers=towers)
            crossing.epoch = epoch
            crossings.append(crossing)
        crossings.append(random_crossing(rng, label + " masked", towers=towers,
                                         masks=showers.random_masks(rng, 0.7)))
    await run(dut, [Bank(0, 0), Bank(1, 0)], crossings)


async def run_fractions(dut, seed, low, high):
    rng = np.random.default_rng(seed)
    crossings = []
    for label, towers in showers.fraction_images(rng, tower_images("fractions")):
        for epoch in (0, 1):
            crossing = random_crossing(rng, label, towers=towers)
            crossing.epoch = epoch
            crossings.append(crossing)
    crossings += [random_crossing(rng, "random") for _ in range(20)]
    await run(dut, [Bank(1, low), Bank(1, high)], crossings)


@cocotb.test()
async def fractions_0_and_1(dut):
    """Fraction values 0 and 1 against saturated and spread centers."""
    await run_fractions(dut, seed_of("cluster_tests", "fractions_0_and_1"), 0, 1)


@cocotb.test()
async def fractions_32_and_63(dut):
    """Fraction values 32 and 63 against saturated and spread centers."""
    await run_fractions(dut, seed_of("cluster_tests", "fractions_32_and_63"), 32, 63)

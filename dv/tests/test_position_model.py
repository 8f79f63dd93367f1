# ============================================================================
# test_position_model.py : SciPy cross-check of the refined positions
# ============================================================================
import math
from fractions import Fraction

import numpy as np
import pytest
from scipy import ndimage

from model import cluster, hcal, selector, showers
from model.config import BankConfig
from tb.cases import seeds_of

SEEDS = seeds_of("test_position_model", "showers")
ROWS, COLS = cluster.ROWS, cluster.COLS
IMAGE_SHAPE = (cluster.IMAGE_ROWS, cluster.IMAGE_COLS)


# ----------------------------------------------------------------------------
# Included towers, read off the tables of the specification
# ----------------------------------------------------------------------------
def mask_bit(mask, column, row):
    """Join bit of a chip tower, zero outside the chip (row -1, column -1)."""
    if 0 <= column < COLS and 0 <= row < ROWS:
        return int(mask[row, column])
    return 0


def included_2x2(column, row, join_right, join_up):
    jr = mask_bit(join_right, column, row)
    ju = mask_bit(join_up, column, row)
    return [(column, row, 1), (column + 1, row, jr), (column, row + 1, ju),
            (column + 1, row + 1, jr & ju)]


def included_3x3(column, row, join_right, join_up):
    def both(x, y):
        return mask_bit(join_right, x, y) & mask_bit(join_up, x, y)

    c, r = column, row
    return [(c, r, 1),
            (c + 1, r, mask_bit(join_right, c, r)),
            (c - 1, r, mask_bit(join_right, c - 1, r)),
            (c, r + 1, mask_bit(join_up, c, r)),
            (c, r - 1, mask_bit(join_up, c, r - 1)),
            (c + 1, r + 1, both(c, r)),
            (c - 1, r + 1, both(c - 1, r)),
            (c + 1, r - 1, both(c, r - 1)),
            (c - 1, r - 1, both(c - 1, r - 1))]


def cluster_weights(towers, column, row, join_right, join_up, cluster3):
    """Image of the ETs that the cluster includes, zero elsewhere."""
    weights = np.zeros(IMAGE_SHAPE, dtype=np.float64)
    pick = included_3x3 if cluster3 else included_2x2
    for x, y, use in pick(column, row, join_right, join_up):
        if use and 0 <= x < IMAGE_SHAPE[1] and 0 <= y < IMAGE_SHAPE[0]:
            weights[y, x] = towers[y, x]
    return weights


# ----------------------------------------------------------------------------
# Center of mass in eighths
# ----------------------------------------------------------------------------
def round_away(value):
    """Nearest integer, halves away from zero.

    A quotient that is not a half lies at least 1 / 4590 from one, far above
    the float error, so the small margin only absorbs that error.
    """
    magnitude = math.floor(abs(value) + 0.5 + 1e-9)
    return magnitude if value >= 0 else -magnitude


def scipy_offsets(towers, column, row, join_right, join_up, cluster3):
    weights = cluster_weights(towers, column, row, join_right, join_up, cluster3)
    if weights.sum() == 0:
        return 0, 0
    center_row, center_column = ndimage.center_of_mass(weights)
    middle = 0.0 if cluster3 else 0.5
    return (round_away(8 * (center_column - column - middle)),
            round_away(8 * (center_row - row - middle)))


def model_offsets(terms, column, row, cluster3):
    raw, dx, dy = terms
    scale = cluster.numerator_scale(cluster3)
    return (cluster.offset(scale * dx[row, column], raw[row, column]),
            cluster.offset(scale * dy[row, column], raw[row, column]))


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def image_for(seed):
    rng = np.random.default_rng(seed)
    towers = showers.shower_image(rng, showers=int(rng.integers(3, 10)))
    if seed % 3 == 2:
        hits = rng.integers(0, IMAGE_SHAPE, size=(6, 2))
        towers[hits[:, 0], hits[:, 1]] = 255
    if seed % 5 == 4:
        # exact halves, for example 30 and 10 give 4 * 20 / 40 = 2 eighths
        towers[6, 3], towers[6, 4], towers[7, 3], towers[7, 4] = 30, 10, 0, 0
    return towers


def masks_for(seed):
    rng = np.random.default_rng(2000 + seed)
    if seed % 3 == 0:
        return showers.cell_size_masks()
    if seed % 3 == 1:
        columns = tuple(sorted(rng.choice(16, size=int(rng.integers(1, 4)), replace=False)))
        rows = tuple(sorted(rng.choice(32, size=int(rng.integers(1, 5)), replace=False)))
        return showers.cell_size_masks(columns, rows)
    return showers.random_masks(rng, keep=0.7)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def test_offset_rounding():
    """Exact rounding of section 8.5 against Fraction, halves away from zero."""
    rng = np.random.default_rng(5)
    for raw in list(range(1, 80)) + [int(value) for value in rng.integers(80, 2296, size=200)]:
        for numerator in range(-8 * raw, 8 * raw + 1, max(1, raw // 40)):
            exact = Fraction(abs(numerator), raw)
            magnitude = int(exact + Fraction(1, 2))
            assert cluster.offset(numerator, raw) == (magnitude if numerator >= 0 else -magnitude)
    assert cluster.offset(720, 240) == 3
    assert cluster.offset(-400, 240) == -2
    assert cluster.offset(-60, 40) == -2
    assert cluster.offset(20, 40) == 1
    assert cluster.offset(0, 0) == 0


def test_worked_example():
    """The 2x2 example of section 8.5, anchor (5, 9) in block 2."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[9, 5], towers[9, 6], towers[10, 5], towers[10, 6] = 20, 150, 10, 60
    join_right, join_up = showers.cell_size_masks()

    raw, dx, dy = cluster.position_terms(towers, join_right, join_up, 0)
    assert (raw[9, 5], 4 * dx[9, 5], 4 * dy[9, 5]) == (240, 720, -400)
    assert scipy_offsets(towers, 5, 9, join_right, join_up, 0) == (3, -2)

    result = cluster.crossing_result(showers.crossing_payloads(towers), BankConfig())
    word = result.max_words[2]
    assert word == 240 | cluster.address_of(5, 9) << 10 | 0x3 << 18 | 0xE << 22
    assert result.unerased_words[2] == word
    assert cluster.offsets_of(word) == (3, -2)


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("cluster3", [0, 1])
def test_every_anchor(seed, cluster3):
    """position_terms and offset at every anchor or center against center_of_mass."""
    towers = image_for(seed)
    join_right, join_up = masks_for(seed)
    terms = cluster.position_terms(towers, join_right, join_up, cluster3)
    checked = 0
    for row in range(ROWS):
        for column in range(COLS):
            if cluster3 and (row == 0 or column == 0):
                continue
            want = scipy_offsets(towers, column, row, join_right, join_up, cluster3)
            assert model_offsets(terms, column, row, cluster3) == want, (column, row)
            checked += want != (0, 0)
    assert checked > 20, "stimulus with too few displaced clusters"


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("cluster3", [0, 1])
def test_maxima_words(seed, cluster3):
    """Bits 25:18 of every maxima word against center_of_mass of its cluster."""
    towers = image_for(seed)
    join_right, join_up = masks_for(seed)
    bank = BankConfig(cluster3=cluster3, fraction=16,
                      join_right=join_right.tolist(), join_up=join_up.tolist())
    result = cluster.crossing_result(showers.crossing_payloads(towers), bank)
    if cluster3:
        qualified = cluster.local_maxima(towers, join_right, join_up, 16)
    else:
        qualified = np.ones((ROWS, COLS), dtype=bool)

    limit = 6 if cluster3 else 4
    for block, word in enumerate(result.max_words):
        assert word >> 26 == 0
        column, row = cluster.tower_of(block, (word >> 10) & 0x3F)
        x, y = cluster.offsets_of(word)
        if qualified[row, column]:
            assert (x, y) == scipy_offsets(towers, column, row, join_right, join_up, cluster3)
        else:
            assert (x, y) == (0, 0)
        assert abs(x) <= limit and abs(y) <= limit


def test_zero_offsets():
    """Raw sum 0, a block without a qualified candidate, and erase."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    # block 0 empty, block 1 with no center that holds 63/64 of its 3x3 sum
    towers[3, 12], towers[3, 13], towers[4, 12] = 40, 40, 40
    towers[20, 4], towers[20, 5] = 90, 30
    payloads = showers.crossing_payloads(towers)

    for cluster3 in (0, 1):
        result = cluster.crossing_result(payloads, BankConfig(cluster3=cluster3, fraction=63))
        assert result.max_words[0] >> 18 == 0
        if cluster3:
            assert result.max_words[1] == 0
    # erased in the maxima frame, kept in the unerased frame; anchor (4, 19) wins the tie
    erased = cluster.crossing_result(payloads, BankConfig(erase=1))
    assert erased.max_words[4] == cluster.address_of(4, 19) << 10
    assert erased.unerased_words[4] == 120 | erased.max_words[4] | 0xE << 18 | 0x4 << 22


def test_hcal_keeps_offsets():
    """Combined HCAL words keep the HCAL cluster's offsets."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[9, 5], towers[9, 6], towers[10, 5], towers[10, 6] = 20, 150, 10, 60
    lanes = showers.crossing_payloads(towers)
    address = cluster.address_of(5, 9)
    lanes[18][0] = 300 | address << 10 | 0xFF << 18
    bank = BankConfig(chip_mode=1)
    bank.route[4 * 2 + hcal.quadrant(address)] = [0, None, None, None]
    bank.hcal_lut[0][address << 1] = 1 << (address & 0x1F)
    result = cluster.crossing_result(lanes, bank)
    assert result.max_words[2] == 540 | address << 10 | 1 << 16 | 0x3 << 18 | 0xE << 22

    bank.hcal_lut[0][address << 1] = 0
    alone = cluster.crossing_result(lanes, bank)
    assert alone.max_words[2] == 240 | address << 10 | 0x3 << 18 | 0xE << 22


@pytest.mark.parametrize("seed", SEEDS[:8])
def test_selector_offset_words(seed):
    """Words 5 to 7 of the selector's maxima frame from the sources its candidates name."""
    rng = np.random.default_rng(seed)
    for _ in range(40):
        high = int(rng.choice([8, 64, 1024]))
        sources = [[int(rng.integers(0, high)) | int(rng.integers(0, 64)) << 10
                    | int(rng.integers(0, 4)) << 16 | int(rng.integers(0, 1 << 14)) << 18
                    for _ in range(8)] for _ in range(16)]
        slots = [selector.Slot(int(rng.integers(0, 20)), int(rng.integers(0, 3)),
                               int(rng.integers(0, 5))) for _ in range(3)]
        result = selector.select(sources, int(rng.integers(0, 1 << 16)), slots, 0x123)

        # slot 2 in maxima words 1 to 4, slots 0 and 1 on the candidate lane
        slot_words = [result.cand_words[0:4], result.cand_words[4:8], result.max_words[0:4]]
        for slot, words in enumerate(slot_words):
            want = 0
            for place, word in enumerate(words):
                if word:
                    source = sources[(word >> 16) & 0xF][(word >> 13) & 0x7]
                    want |= ((source >> 18) & 0xFF) << (8 * place)
            assert result.max_words[4 + slot] == want
        assert result.max_words[7] == 0

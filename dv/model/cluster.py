# ============================================================================
# cluster.py : reference model of the cluster path
# ============================================================================
"""Tower image, clusters, block maxima, particle ID and pion tag of one crossing.

Arrays are indexed ``[row, column]``. The tower image holds rows 0 to 32 and
columns 0 to 16, the halo included. Mask arrays hold the 32 x 16 towers of
the chip.
"""

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np
from tb import fcov

from . import hcal, pi0
from .config import BankConfig

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
ROWS = 32
COLS = 16
IMAGE_ROWS = ROWS + 1
IMAGE_COLS = COLS + 1
PS_COLS = 19
PS_ROWS = 33

ET_SAT = 255
SUM_SAT = 1023
BLOCK_DIM = 8
NUM_BLOCKS = 8

LANE_HALO_ROW = 16
LANE_HALO_COL = 17
LANE_PS0 = 18
NUM_PS_LANES = 5

MODE_ECAL = 0
MODE_HCAL = 1
MODE_SELECTOR = 2

FLAG_PHOTON = 1
FLAG_ELECTRON = 2

POS_LSB = 18
OFFSET_MASK = 0xF
NUMERATOR_2X2 = 4
NUMERATOR_3X3 = 8


@dataclass
class ClusterResult:
    """Maxima of one crossing as they leave the cluster path."""

    max_words: List[int]
    unerased_words: List[int]
    parity_error: bool
    offsets: List[tuple] = field(default_factory=list)
    parity_addresses: List[int] = field(default_factory=list)
    combined: List[hcal.Combination] = field(default_factory=list)
    pion: Optional[tuple] = None


# ----------------------------------------------------------------------------
# Images
# ----------------------------------------------------------------------------
def _byte(word: int, index: int) -> int:
    return (word >> (8 * index)) & 0xFF


def tower_image(released: List[List[int]]) -> np.ndarray:
    """Towers of columns 0 to 16 and rows 0 to 32."""
    towers = np.zeros((IMAGE_ROWS, IMAGE_COLS), dtype=np.int64)

    # own columns and the right halo column
    for column in range(IMAGE_COLS):
        lane = column if column < COLS else LANE_HALO_COL
        for row in range(ROWS):
            towers[row, column] = _byte(released[lane][row // 4], row % 4)

    # row above and corner
    halo = released[LANE_HALO_ROW]
    for column in range(COLS):
        towers[ROWS, column] = _byte(halo[column // 4], column % 4)
    towers[ROWS, COLS] = _byte(halo[4], 0)
    return towers


def preshower_image(released: List[List[int]]):
    """Preshower and bi-pad bits, indexed ``[row, column + 1]``."""
    vector = 0
    for index in range(NUM_PS_LANES * 8):
        word = released[LANE_PS0 + index // 8][index % 8]
        vector |= (word & 0xFFFFFFFF) << (32 * index)

    preshower = np.zeros((PS_ROWS, PS_COLS), dtype=np.int64)
    bipad = np.zeros((PS_ROWS, PS_COLS), dtype=np.int64)
    for row in range(PS_ROWS):
        for column in range(-1, PS_COLS - 1):
            cell = PS_COLS * row + column + 1
            preshower[row, column + 1] = (vector >> (2 * cell)) & 1
            bipad[row, column + 1] = (vector >> (2 * cell + 1)) & 1
    return preshower, bipad


def mask_arrays(bank: BankConfig):
    join_right = np.array(bank.join_right, dtype=np.int64).reshape(ROWS, COLS) & 1
    join_up = np.array(bank.join_up, dtype=np.int64).reshape(ROWS, COLS) & 1
    return join_right, join_up


# ----------------------------------------------------------------------------
# Neighbourhood access
# ----------------------------------------------------------------------------
def _padded(array: np.ndarray, rows: int, cols: int) -> np.ndarray:
    """Copy into a zero frame with one spare row and column on every side."""
    frame = np.zeros((rows + 2, cols + 2), dtype=np.int64)
    frame[1:array.shape[0] + 1, 1:array.shape[1] + 1] = array
    return frame


def _shift(frame: np.ndarray, d_row: int, d_col: int) -> np.ndarray:
    """Value at (c + d_col, r + d_row) for every chip tower (c, r)."""
    return frame[1 + d_row:1 + d_row + ROWS, 1 + d_col:1 + d_col + COLS]


# ----------------------------------------------------------------------------
# 2x2 clusters
# ----------------------------------------------------------------------------
def sums_2x2(towers: np.ndarray, join_right: np.ndarray, join_up: np.ndarray):
    """Masked 2x2 ET and saturation flag for every anchor."""
    frame = _padded(towers, IMAGE_ROWS, IMAGE_COLS)
    parts = [
        (_shift(frame, 0, 0), np.ones_like(join_right)),
        (_shift(frame, 0, 1), join_right),
        (_shift(frame, 1, 0), join_up),
        (_shift(frame, 1, 1), join_right & join_up),
    ]
    total = np.zeros((ROWS, COLS), dtype=np.int64)
    saturated = np.zeros((ROWS, COLS), dtype=bool)
    for values, include in parts:
        total += values * include
        saturated |= (include == 1) & (values == ET_SAT)
    et = np.where(saturated, SUM_SAT, np.minimum(total, SUM_SAT))
    return et, saturated


# ----------------------------------------------------------------------------
# 3x3 clusters
# ----------------------------------------------------------------------------
def neighbours_3x3(join_right: np.ndarray, join_up: np.ndarray):
    """(d_row, d_col, include, precedes) for the eight neighbours of a center."""
    jr = _padded(join_right, ROWS, COLS)
    ju = _padded(join_up, ROWS, COLS)

    def both(d_row, d_col):
        return _shift(jr, d_row, d_col) & _shift(ju, d_row, d_col)

    # address order: down-left, down, down-right, left, right, up-left, up, up-right
    return [
        (-1, -1, both(-1, -1), True),
        (-1, 0, _shift(ju, -1, 0), True),
        (-1, 1, both(-1, 0), True),
        (0, -1, _shift(jr, 0, -1), True),
        (0, 1, _shift(jr, 0, 0), False),
        (1, -1, both(0, -1), False),
        (1, 0, _shift(ju, 0, 0), False),
        (1, 1, both(0, 0), False),
    ]


def sums_3x3(towers: np.ndarray, join_right: np.ndarray, join_up: np.ndarray):
    """Raw 12-bit sum, reported ET and saturation flag for every center."""
    frame = _padded(towers, IMAGE_ROWS, IMAGE_COLS)
    center = _shift(frame, 0, 0)
    raw = center.copy()
    saturated = center == ET_SAT
    for d_row, d_col, include, _ in neighbours_3x3(join_right, join_up):
        values = _shift(frame, d_row, d_col)
        raw += values * include
        saturated |= (include == 1) & (values == ET_SAT)
    et = np.where(saturated, SUM_SAT, np.minimum(raw, SUM_SAT))
    return raw, et, saturated


def local_maxima(towers: np.ndarray, join_right: np.ndarray, join_up: np.ndarray,
                 fraction: int) -> np.ndarray:
    """Qualified 3x3 centers: local maximum, fraction test, not on row or column 0."""
    frame = _padded(towers, IMAGE_ROWS, IMAGE_COLS)
    center = _shift(frame, 0, 0)
    raw, _, _ = sums_3x3(towers, join_right, join_up)

    qualified = np.ones((ROWS, COLS), dtype=bool)
    qualified[0, :] = False
    qualified[:, 0] = False

    for d_row, d_col, include, precedes in neighbours_3x3(join_right, join_up):
        values = _shift(frame, d_row, d_col)
        wins = center > values if precedes else center >= values
        qualified &= (include == 0) | wins

    # fraction in 64ths, a saturated center always passes
    holds_fraction = (64 * center >= fraction * raw) | (center == ET_SAT)
    return qualified & holds_fraction


# ----------------------------------------------------------------------------
# Position refinement
# ----------------------------------------------------------------------------
def position_terms(towers: np.ndarray, join_right: np.ndarray, join_up: np.ndarray,
                   cluster3: int = 0):
    """Raw sum and signed column and row differences for every anchor or center.

    In 2x2 mode dx is E(column c+1) - E(column c), in 3x3 mode E(column c+1)
    - E(column c-1), each over the included towers only, and dy likewise for
    the rows. The raw sum is never saturated.
    """
    frame = _padded(towers, IMAGE_ROWS, IMAGE_COLS)
    every = np.ones_like(join_right)
    if cluster3:
        parts = [(0, 0, every)] + [(d_row, d_col, include)
                                   for d_row, d_col, include, _ in
                                   neighbours_3x3(join_right, join_up)]
        weight = {-1: -1, 0: 0, 1: 1}
    else:
        parts = [(0, 0, every), (0, 1, join_right), (1, 0, join_up),
                 (1, 1, join_right & join_up)]
        weight = {0: -1, 1: 1}

    raw = np.zeros((ROWS, COLS), dtype=np.int64)
    dx = np.zeros((ROWS, COLS), dtype=np.int64)
    dy = np.zeros((ROWS, COLS), dtype=np.int64)
    for d_row, d_col, include in parts:
        values = _shift(frame, d_row, d_col) * include
        raw += values
        dx += weight[d_col] * values
        dy += weight[d_row] * values
    return raw, dx, dy


def offset(numerator: int, raw: int) -> int:
    """numerator / raw to the nearest integer, halves away from zero, 0 for raw 0."""
    numerator, raw = int(numerator), int(raw)
    if raw <= 0:
        return 0
    magnitude = (2 * abs(numerator) + raw) // (2 * raw)
    return magnitude if numerator >= 0 else -magnitude


def numerator_scale(cluster3: int) -> int:
    return NUMERATOR_3X3 if cluster3 else NUMERATOR_2X2


def position_field(x: int, y: int) -> int:
    """Bits 7:0 of the offsets, {Y[3:0], X[3:0]}."""
    return (y & OFFSET_MASK) << 4 | (x & OFFSET_MASK)


def signed_offset(value: int) -> int:
    value &= OFFSET_MASK
    return value - 16 if value & 0x8 else value


def offsets_of(word: int):
    """(X, Y) of a maxima word."""
    return signed_offset(word >> POS_LSB), signed_offset(word >> (POS_LSB + 4))


# ----------------------------------------------------------------------------
# Block maxima
# ----------------------------------------------------------------------------
def block_of(column: int, row: int) -> int:
    return 2 * (row // BLOCK_DIM) + column // BLOCK_DIM


def address_of(column: int, row: int) -> int:
    return (row % BLOCK_DIM) * BLOCK_DIM + column % BLOCK_DIM


def tower_of(block: int, address: int):
    """(column, row) of a block address."""
    column = (block % 2) * BLOCK_DIM + address % BLOCK_DIM
    row = (block // 2) * BLOCK_DIM + address // BLOCK_DIM
    return column, row


def block_maxima(et: np.ndarray, qualified: np.ndarray):
    """(ET, address) per block, ties to the lower address."""
    maxima = []
    for block in range(NUM_BLOCKS):
        best_et, best_address, found = 0, 0, False
        for address in range(BLOCK_DIM * BLOCK_DIM):
            column, row = tower_of(block, address)
            if not qualified[row, column]:
                continue
            if not found or et[row, column] > best_et:
                best_et, best_address, found = int(et[row, column]), address, True
        maxima.append((best_et, best_address))
    return maxima


# ----------------------------------------------------------------------------
# Particle ID
# ----------------------------------------------------------------------------
def anchor_of(column: int, row: int, cluster3: int, et_2x2: np.ndarray):
    """Lower-left cell of the 2x2 cluster whose cells the PID looks at."""
    if not cluster3:
        return column, row

    # a qualified center never lies on row or column 0
    options = [(column - 1, row - 1), (column, row - 1), (column - 1, row), (column, row)]
    best = options[0]
    for x, y in options[1:]:
        if et_2x2[y, x] > et_2x2[best[1], best[0]]:
            best = (x, y)
    return best


def lut_address(anchor, polarity: int, preshower: np.ndarray, bipad: np.ndarray) -> int:
    x, y = anchor
    side = 1 if polarity == 0 else -1
    cells = [(x, y), (x + 1, y), (x, y + 1), (x + 1, y + 1)]
    ps_bits = 0
    match_bits = 0
    for index, (cx, cy) in enumerate(cells):
        ps = int(preshower[cy, cx + 1])
        bp = int(bipad[cy, cx + 1]) | int(bipad[cy, cx + side + 1])
        ps_bits |= ps << index
        match_bits |= (ps & bp) << index
    return (match_bits << 4) | ps_bits


def max_word(et: int, address: int, flags: int, position: int = 0) -> int:
    return ((et & 0x3FF) | ((address & 0x3F) << 10) | ((flags & 0x3) << 16)
            | ((position & 0xFF) << POS_LSB))


# ----------------------------------------------------------------------------
# Crossing
# ----------------------------------------------------------------------------
def crossing_result(released: List[List[int]], bank: BankConfig) -> Optional[ClusterResult]:
    """Maxima words of one released crossing, or None in selector mode."""
    if bank.chip_mode == MODE_SELECTOR:
        return None

    towers = tower_image(released)
    join_right, join_up = mask_arrays(bank)
    et_2x2, _ = sums_2x2(towers, join_right, join_up)

    if bank.cluster3:
        _, et, _ = sums_3x3(towers, join_right, join_up)
        qualified = local_maxima(towers, join_right, join_up, bank.fraction)
    else:
        et = et_2x2
        qualified = np.ones((ROWS, COLS), dtype=bool)
    maxima = block_maxima(et, qualified)

    # offsets of every maximum, zero for a block without a qualified candidate
    raw, dx, dy = position_terms(towers, join_right, join_up, bank.cluster3)
    scale = numerator_scale(bank.cluster3)
    offsets = []
    for block, (_, address) in enumerate(maxima):
        column, row = tower_of(block, address)
        if qualified[row, column]:
            offsets.append((offset(scale * dx[row, column], raw[row, column]),
                            offset(scale * dy[row, column], raw[row, column])))
        else:
            offsets.append((0, 0))
    positions = [position_field(x, y) for x, y in offsets]

    ecal = bank.chip_mode == MODE_ECAL
    preshower, bipad = preshower_image(released) if ecal else (None, None)

    max_words, unerased_words, parity_addresses = [], [], []
    for block, (block_et, address) in enumerate(maxima):
        flags = 0
        if ecal and block_et > 0:
            column, row = tower_of(block, address)
            anchor = anchor_of(column, row, bank.cluster3, et_2x2)
            entry = lut_address(anchor, bank.polarity, preshower, bipad)
            if bank.pid_parity_bad[entry]:
                parity_addresses.append(entry)
            else:
                flags = bank.pid_lut[entry] & 0x3

        unerased_words.append(max_word(block_et, address, flags, positions[block]))
        erased = ecal and bank.erase and flags == 0
        if erased:
            max_words.append(max_word(0, address, flags))
        else:
            max_words.append(max_word(block_et, address, flags, positions[block]))

    # pion tag, on a photon word that erase never clears
    pion = None
    if ecal:
        if fcov.enabled():
            pi0.cover(unerased_words, bank)
        pion = pi0.tag(unerased_words, bank)
        if pion is not None:
            lead, partner = pion
            unerased_words[lead] |= pi0.tag_field(partner)
            max_words[lead] |= pi0.tag_field(partner)

    # the combiner replaces bits 17:0 only
    combined = []
    if bank.chip_mode == MODE_HCAL:
        combined = hcal.combine(maxima, released, bank)
        max_words = [max_word(outcome.et, address, outcome.flags, position)
                     for outcome, (_, address), position in zip(combined, maxima, positions)]
        unerased_words = list(max_words)

    result = ClusterResult(max_words=max_words,
                           unerased_words=unerased_words,
                           parity_error=bool(parity_addresses) or any(o.parity for o in combined),
                           offsets=offsets,
                           parity_addresses=parity_addresses,
                           combined=combined,
                           pion=pion)
    if fcov.enabled():
        _cover(bank, result, join_right, join_up)
        _cover_positions(bank, result, towers, maxima, qualified, (raw, dx, dy),
                         join_right, join_up)
    return result


def _cover(bank: BankConfig, result: ClusterResult, join_right: np.ndarray,
           join_up: np.ndarray) -> None:
    mode = "ecal" if bank.chip_mode == MODE_ECAL else "hcal"
    fcov.hit(f"mode/{mode}/{'3x3' if bank.cluster3 else '2x2'}")
    if not join_right[:, COLS - 1].all():
        fcov.hit("mask/halo_right")
    if not join_up[ROWS - 1, :].all():
        fcov.hit("mask/halo_up")
    if not (join_right[:, :COLS - 1].all() and join_up[:ROWS - 1, :].all()):
        fcov.hit("mask/cell_size")
    if result.parity_addresses:
        fcov.hit("parity/pid")
        fcov.hit("degraded/pid_parity")
    for outcome in result.combined:
        for read in outcome.parity:
            fcov.hit(f"parity/hcal{read.slot}")
            fcov.hit("degraded/hcal_parity")


def _cover_positions(bank: BankConfig, result: ClusterResult, towers: np.ndarray, maxima,
                     qualified: np.ndarray, terms, join_right: np.ndarray,
                     join_up: np.ndarray) -> None:
    raw, dx, dy = terms
    scale = numerator_scale(bank.cluster3)
    mode = "ecal" if bank.chip_mode == MODE_ECAL else "hcal"
    every = np.ones_like(join_right)
    full_raw, _, _ = position_terms(towers, every, every, bank.cluster3)
    own = towers.copy()
    own[ROWS, :] = 0
    own[:, COLS] = 0
    own_raw, _, _ = position_terms(own, join_right, join_up, bank.cluster3)
    if bank.cluster3:
        _, _, saturated = sums_3x3(towers, join_right, join_up)
    else:
        _, saturated = sums_2x2(towers, join_right, join_up)
    edge = 6 if bank.cluster3 else 4

    for block, (block_et, address) in enumerate(maxima):
        column, row = tower_of(block, address)
        if not qualified[row, column]:
            if bank.cluster3:
                fcov.hit("position/no_candidate")
            continue
        x, y = result.offsets[block]
        if raw[row, column] == 0:
            fcov.hit("position/raw_zero")
            continue
        moved = (x, y) != (0, 0)
        if moved:
            fcov.hit(f"position/{mode}/{'3x3' if bank.cluster3 else '2x2'}")
        if edge in (abs(x), abs(y)):
            fcov.hit(f"position/edge_{'3x3' if bank.cluster3 else '2x2'}")
        for numerator in (scale * dx[row, column], scale * dy[row, column]):
            if numerator and (2 * abs(int(numerator))) % (2 * int(raw[row, column])) \
                    == raw[row, column]:
                fcov.hit("position/half_away")
        if moved and saturated[row, column]:
            fcov.hit("position/saturated")
        if moved and full_raw[row, column] != raw[row, column]:
            fcov.hit("position/masked")
        if moved and own_raw[row, column] != raw[row, column]:
            fcov.hit("position/halo")
        if mode == "ecal" and moved and (result.max_words[block] & 0x3FF) == 0:
            fcov.hit("position/erased")
        if mode == "hcal" and moved and result.combined:
            added = result.combined[block].flags & hcal.FLAG_ADDED
            fcov.hit("position/hcal_added" if added else "position/hcal_alone")

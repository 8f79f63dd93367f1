# ============================================================================
# showers.py : random tower and preshower images on fixed seeds
# ============================================================================
"""Images use the layout of the cluster model: ``towers[row, column]`` over
rows 0 to 32 and columns 0 to 16, and preshower or bi-pad bits at
``[row, column + 1]`` over columns -1 to 17.
"""

from typing import List

import numpy as np

from .cluster import COLS, IMAGE_COLS, IMAGE_ROWS, PS_COLS, PS_ROWS, ROWS

NUM_LANES = 24

# share of a shower's energy in the center, the four sides and the four corners
PROFILE = np.array([[0.03, 0.08, 0.03],
                    [0.08, 0.56, 0.08],
                    [0.03, 0.08, 0.03]])


# ----------------------------------------------------------------------------
# Towers
# ----------------------------------------------------------------------------
def background(rng: np.random.Generator, occupancy: float, max_et: int = 24) -> np.ndarray:
    """Noise towers, each occupied with the given probability."""
    occupied = rng.random((IMAGE_ROWS, IMAGE_COLS)) < occupancy
    values = rng.integers(1, max_et + 1, size=(IMAGE_ROWS, IMAGE_COLS))
    return np.where(occupied, values, 0).astype(np.int64)


def add_shower(towers: np.ndarray, rng: np.random.Generator, column: int, row: int,
               energy: int) -> None:
    """Deposit a shower around (column, row), saturating towers at 255."""
    smear = rng.uniform(0.8, 1.2, size=PROFILE.shape)
    for d_row in range(-1, 2):
        for d_col in range(-1, 2):
            x, y = column + d_col, row + d_row
            if 0 <= x < IMAGE_COLS and 0 <= y < IMAGE_ROWS:
                share = PROFILE[d_row + 1, d_col + 1] * smear[d_row + 1, d_col + 1]
                towers[y, x] = min(255, towers[y, x] + int(round(energy * share)))


def shower_image(rng: np.random.Generator, showers: int = 6, occupancy: float = None,
                 max_energy: int = 600) -> np.ndarray:
    """Background between 5 and 10 percent occupancy plus random showers."""
    if occupancy is None:
        occupancy = rng.uniform(0.05, 0.10)
    towers = background(rng, occupancy)
    for _ in range(showers):
        column = int(rng.integers(0, IMAGE_COLS))
        row = int(rng.integers(0, IMAGE_ROWS))
        add_shower(towers, rng, column, row, int(rng.integers(20, max_energy)))
    return towers


def saturated_image() -> np.ndarray:
    return np.full((IMAGE_ROWS, IMAGE_COLS), 255, dtype=np.int64)


def full_image(rng: np.random.Generator, showers: int = 6) -> np.ndarray:
    """Every tower nonzero, with showers on top."""
    towers = background(rng, 1.0)
    for _ in range(showers):
        column = int(rng.integers(0, IMAGE_COLS))
        row = int(rng.integers(0, IMAGE_ROWS))
        add_shower(towers, rng, column, row, int(rng.integers(20, 900)))
    return towers


# ----------------------------------------------------------------------------
# Corner-case images
# ----------------------------------------------------------------------------
def empty_image():
    return np.zeros((IMAGE_ROWS, IMAGE_COLS), dtype=np.int64)


def tie_images(rng, crafted):
    """Equal maxima, isolated towers and plateaus at group and block edges.

    ``crafted`` holds the stored images by name. The noisy plateau image holds
    only its plateaus, which are laid over a noise background.
    """
    images = [(name, crafted[name].copy()) for name in ("isolated", "copies", "plateaus")]
    towers = background(rng, 0.08)
    plateaus = crafted["noisy plateau"]
    images.append(("noisy plateau", np.where(plateaus > 0, plateaus, towers)))
    return images


def fraction_images(rng, crafted):
    """Showers with saturated and unsaturated centers at several spreads.

    The last image is the stored fraction boundary image of ``crafted``.
    """
    images = []
    for spread in (0, 10, 40, 120, 250):
        towers = background(rng, 0.06)
        for block in range(8):
            row = 8 * (block // 2) + int(rng.integers(1, 7))
            column = 8 * (block % 2) + int(rng.integers(1, 7))
            center = 255 if block % 2 else int(rng.integers(60, 255))
            towers[row - 1:row + 2, column - 1:column + 2] = np.minimum(
                rng.integers(0, spread + 1, size=(3, 3)), center - 1 if center < 255 else 254)
            towers[row, column] = center
        images.append((f"spread {spread}", towers))
    images.append(("fraction boundary", crafted["boundary"].copy()))
    return images


# ----------------------------------------------------------------------------
# Preshower and bi-pads
# ----------------------------------------------------------------------------
def preshower_bits(rng: np.random.Generator, towers: np.ndarray, occupancy: float = 0.2,
                   threshold: int = 40):
    """Preshower bits on busy towers and at random, bi-pads at random."""
    preshower = (rng.random((PS_ROWS, PS_COLS)) < occupancy).astype(np.int64)
    bipad = (rng.random((PS_ROWS, PS_COLS)) < occupancy).astype(np.int64)
    busy = towers >= threshold
    preshower[:, 1:IMAGE_COLS + 1] |= busy & (rng.random(busy.shape) < 0.7)
    bipad[:, 1:IMAGE_COLS + 1] |= busy & (rng.random(busy.shape) < 0.4)
    return preshower, bipad


# ----------------------------------------------------------------------------
# Masks
# ----------------------------------------------------------------------------
def random_masks(rng: np.random.Generator, keep: float = 0.8):
    join_right = (rng.random((ROWS, COLS)) < keep).astype(np.int64)
    join_up = (rng.random((ROWS, COLS)) < keep).astype(np.int64)
    return join_right, join_up


def cell_size_masks(column_breaks=(), row_breaks=()):
    """All joined except across the given boundaries.

    A column break ``c`` cuts between columns ``c`` and ``c + 1``, a row break
    ``r`` between rows ``r`` and ``r + 1``.
    """
    join_right = np.ones((ROWS, COLS), dtype=np.int64)
    join_up = np.ones((ROWS, COLS), dtype=np.int64)
    for column in column_breaks:
        join_right[:, column] = 0
    for row in row_breaks:
        join_up[row, :] = 0
    return join_right, join_up


# ----------------------------------------------------------------------------
# Lane payloads
# ----------------------------------------------------------------------------
def _pack_bytes(values) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * index)
    return word


def tower_payloads(towers: np.ndarray) -> List[List[int]]:
    """Payloads of logical lanes 0 to 17 (tower columns, halo row, halo column)."""
    lanes = []
    for column in range(IMAGE_COLS):
        words = [_pack_bytes(towers[4 * w:4 * w + 4, column]) for w in range(8)]
        lanes.append(words)

    halo_row = [_pack_bytes(towers[ROWS, 4 * w:4 * w + 4]) for w in range(4)]
    halo_row += [int(towers[ROWS, COLS]) & 0xFF, 0, 0, 0]
    # column 16 travels on lane 17, after the halo row on lane 16
    return lanes[:COLS] + [halo_row, lanes[COLS]]


def preshower_payloads(preshower: np.ndarray, bipad: np.ndarray) -> List[List[int]]:
    """Payloads of logical lanes 18 to 22."""
    vector = 0
    for row in range(PS_ROWS):
        for column in range(PS_COLS):
            cell = PS_COLS * row + column
            vector |= (int(preshower[row, column]) & 1) << (2 * cell)
            vector |= (int(bipad[row, column]) & 1) << (2 * cell + 1)
    words = [(vector >> (32 * index)) & 0xFFFFFFFF for index in range(40)]
    return [words[8 * lane:8 * lane + 8] for lane in range(5)]


def crossing_payloads(towers: np.ndarray, preshower: np.ndarray = None,
                      bipad: np.ndarray = None) -> List[List[int]]:
    """Released payloads of all 24 logical lanes, unused lanes zero."""
    lanes = tower_payloads(towers)
    if preshower is None:
        lanes += [[0] * 8 for _ in range(5)]
    else:
        lanes += preshower_payloads(preshower, bipad)
    lanes.append([0] * 8)
    assert len(lanes) == NUM_LANES
    return lanes

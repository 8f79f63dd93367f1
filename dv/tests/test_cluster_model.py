# ============================================================================
# test_cluster_model.py : SciPy cross-check of the cluster model
# ============================================================================
import numpy as np
import pytest
from scipy import ndimage

from model import cluster, showers
from model.config import BankConfig
from tb.cases import seeds_of

SEEDS = seeds_of("test_cluster_model", "showers")
ROWS, COLS = cluster.ROWS, cluster.COLS

# kernels over [d_row + 1, d_col + 1]
WINDOW_2X2 = np.array([[0, 0, 0],
                       [0, 1, 1],
                       [0, 1, 1]])
WINDOW_3X3 = np.ones((3, 3), dtype=int)
PRECEDING = np.array([[1, 1, 1],
                      [1, 0, 0],
                      [0, 0, 0]], dtype=bool)
NEIGHBOURS = np.array([[1, 1, 1],
                       [1, 0, 1],
                       [1, 1, 1]], dtype=bool)


# ----------------------------------------------------------------------------
# Independent computation
# ----------------------------------------------------------------------------
def region_labels(column_breaks, row_breaks):
    """Cell-size region of every image tower, cut after each listed index."""
    columns = np.array([sum(1 for b in column_breaks if c > b) for c in range(COLS + 1)])
    rows = np.array([sum(1 for b in row_breaks if r > b) for r in range(ROWS + 1)])
    return rows[:, None] * 100 + columns[None, :]


def scipy_sums(towers, labels, window):
    """Windowed sums restricted to the region of the anchor or center."""
    raw = np.zeros(towers.shape, dtype=np.int64)
    saturated = np.zeros(towers.shape, dtype=bool)
    for label in np.unique(labels):
        inside = labels == label
        part = np.where(inside, towers, 0)
        full = np.where(inside & (towers == 255), 1, 0)
        raw += np.where(inside, ndimage.correlate(part, window, mode="constant"), 0)
        saturated |= inside & (ndimage.correlate(full, window, mode="constant") > 0)
    et = np.where(saturated, 1023, np.minimum(raw, 1023))
    return raw[:ROWS, :COLS], et[:ROWS, :COLS]


def scipy_maxima(towers, labels, fraction):
    """Plateau-aware local maxima: highest of the window, above those before it."""
    qualified = np.zeros(towers.shape, dtype=bool)
    for label in np.unique(labels):
        inside = labels == label
        part = np.where(inside, towers, -1)
        around = ndimage.maximum_filter(part, footprint=NEIGHBOURS, mode="constant", cval=-1)
        before = ndimage.maximum_filter(part, footprint=PRECEDING, mode="constant", cval=-1)
        qualified |= inside & (towers >= around) & (towers > before)
    qualified[0, :] = False
    qualified[:, 0] = False

    raw, _ = scipy_sums(towers, labels, WINDOW_3X3)
    center = towers[:ROWS, :COLS]
    holds = (64 * center >= fraction * raw) | (center == 255)
    return qualified[:ROWS, :COLS] & holds


def scipy_block_maxima(et, qualified):
    """Block maxima through labelled maximum_position, first position on ties."""
    blocks = np.array([[cluster.block_of(c, r) for c in range(COLS)] for r in range(ROWS)])
    ranked = np.where(qualified, et, -1)
    result = []
    for block in range(cluster.NUM_BLOCKS):
        value = ndimage.maximum(ranked, labels=blocks, index=block)
        if value < 0:
            result.append((0, 0))
            continue
        row, column = ndimage.maximum_position(ranked, labels=blocks, index=block)
        result.append((int(value), cluster.address_of(column, row)))
    return result


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def image_for(seed):
    rng = np.random.default_rng(seed)
    towers = showers.shower_image(rng, showers=int(rng.integers(2, 10)))
    if seed % 4 == 3:
        # sprinkle saturated towers and small plateaus
        hits = rng.integers(0, [cluster.IMAGE_ROWS, cluster.IMAGE_COLS], size=(6, 2))
        towers[hits[:, 0], hits[:, 1]] = 255
        row, column = int(rng.integers(1, 30)), int(rng.integers(1, 14))
        towers[row:row + 2, column:column + 2] = 90
    return towers


def breaks_for(seed):
    rng = np.random.default_rng(1000 + seed)
    if seed % 2 == 0:
        return (), ()
    columns = tuple(sorted(rng.choice(16, size=int(rng.integers(1, 4)), replace=False)))
    rows = tuple(sorted(rng.choice(32, size=int(rng.integers(1, 5)), replace=False)))
    return columns, rows


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("seed", SEEDS)
def test_sums_2x2(seed):
    towers = image_for(seed)
    column_breaks, row_breaks = breaks_for(seed)
    join_right, join_up = showers.cell_size_masks(column_breaks, row_breaks)

    model_et, _ = cluster.sums_2x2(towers, join_right, join_up)
    _, expected = scipy_sums(towers, region_labels(column_breaks, row_breaks), WINDOW_2X2)
    np.testing.assert_array_equal(model_et, expected)


@pytest.mark.parametrize("seed", SEEDS)
def test_sums_3x3(seed):
    towers = image_for(seed)
    column_breaks, row_breaks = breaks_for(seed)
    join_right, join_up = showers.cell_size_masks(column_breaks, row_breaks)

    model_raw, model_et, _ = cluster.sums_3x3(towers, join_right, join_up)
    labels = region_labels(column_breaks, row_breaks)
    raw, et = scipy_sums(towers, labels, WINDOW_3X3)

    np.testing.assert_array_equal(model_raw, raw)
    np.testing.assert_array_equal(model_et, et)


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("fraction", [0, 1, 20, 32, 63])
def test_local_maxima(seed, fraction):
    towers = image_for(seed)
    column_breaks, row_breaks = breaks_for(seed)
    join_right, join_up = showers.cell_size_masks(column_breaks, row_breaks)

    model = cluster.local_maxima(towers, join_right, join_up, fraction)
    expected = scipy_maxima(towers, region_labels(column_breaks, row_breaks), fraction)
    np.testing.assert_array_equal(model, expected)
    if fraction == 0 and not column_breaks:
        assert model.any(), "stimulus without a single local maximum"


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("cluster3", [0, 1])
def test_block_maxima(seed, cluster3):
    towers = image_for(seed)
    column_breaks, row_breaks = breaks_for(seed)
    join_right, join_up = showers.cell_size_masks(column_breaks, row_breaks)
    labels = region_labels(column_breaks, row_breaks)

    if cluster3:
        _, et = scipy_sums(towers, labels, WINDOW_3X3)
        qualified = scipy_maxima(towers, labels, 16)
    else:
        _, et = scipy_sums(towers, labels, WINDOW_2X2)
        qualified = np.ones((ROWS, COLS), dtype=bool)

    bank = BankConfig(cluster3=cluster3, fraction=16,
                      join_right=join_right.tolist(), join_up=join_up.tolist())
    result = cluster.crossing_result(showers.crossing_payloads(towers), bank)
    seen = [(w & 0x3FF, (w >> 10) & 0x3F) for w in result.max_words]
    assert seen == scipy_block_maxima(et, qualified)


def test_plateau_gives_one_maximum():
    towers = np.zeros((cluster.IMAGE_ROWS, cluster.IMAGE_COLS), dtype=np.int64)
    towers[10:12, 4:7] = 50
    qualified = cluster.local_maxima(towers, *showers.cell_size_masks(), 0)
    assert [tuple(int(i) for i in p) for p in np.argwhere(qualified)] == [(10, 4)]
    assert scipy_maxima(towers, region_labels((), ()), 0).sum() == 1

# ============================================================================
# chain_expect.py : chain results worked out from the placed showers
# ============================================================================
"""Expected maxima and candidates of the chain, computed over the whole
calorimeter image rather than chip by chip, so that they are independent of
the chip model.
"""

from __future__ import annotations

from dataclasses import dataclass, replace
from fractions import Fraction
from typing import Callable, Dict, Iterable, List, Optional

import numpy as np
from scipy import ndimage

from chain_bench import ABOVE, ECAL_CHIPS, ORIGIN, RIGHT_OF, SOURCE_LANE, Scene
from model.frames import candidate_word

ET_SATURATED = 255
CLUSTER_ET_MAX = 1023
PHOTON_FLAG, ELECTRON_FLAG = 1, 2
PHOTON, ELECTRON, HADRON, PION = 0, 1, 2, 3
OFFSET_LSB = 18
LEAD_BIT = 26
PARTNER_LSB = 27
MASS_MAX = (1 << 31) - 1


# ----------------------------------------------------------------------------
# Released tower images
# ----------------------------------------------------------------------------
def chip_views(scene: Scene, drive_edges: bool, disabled: Optional[Dict[str, Iterable]] = None,
               zeroed: Optional[Dict[str, Iterable]] = None) -> Dict[str, np.ndarray]:
    """33 x 17 image that each ECAL chip clusters, halo included.

    ``disabled`` names the halo lanes (16, 17) switched off per chip, and
    ``zeroed`` the own tower columns that a chip drops for a failed check.
    The chip above sends its row 0 and, as corner, its own column 16 at row 0,
    so relays are taken from the neighbours' views in dependency order.
    """
    disabled = disabled or {}
    zeroed = zeroed or {}
    views = {}
    for chip in ("d", "c", "b", "a"):
        view = scene.chip_towers(chip).copy()
        for column in zeroed.get(chip, ()):
            view[:32, column] = 0
        right, above = RIGHT_OF.get(chip), ABOVE.get(chip)
        off = set(disabled.get(chip, ()))

        if 17 in off or (right is None and not drive_edges):
            view[:32, 16] = 0
        elif right is not None:
            view[:32, 16] = views[right][:32, 0]

        if 16 in off or (above is None and not drive_edges):
            view[32, :] = 0
        elif above is not None:
            view[32, :] = views[above][0, :]
        views[chip] = view
    return views


def hcal_view(scene: Scene) -> np.ndarray:
    """HCAL image with its halo lanes switched off."""
    view = scene.hcal.copy()
    view[32, :] = 0
    view[:, 16] = 0
    return view


# ----------------------------------------------------------------------------
# Clusters and block maxima
# ----------------------------------------------------------------------------
def cluster_et(view: np.ndarray) -> np.ndarray:
    """2x2 cluster ET anchored at every tower, all towers joined, [row, column]."""
    quad = np.stack([view[:32, :16], view[:32, 1:17], view[1:33, :16], view[1:33, 1:17]])
    et = np.minimum(quad.sum(axis=0), CLUSTER_ET_MAX)
    et[(quad == ET_SATURATED).any(axis=0)] = CLUSTER_ET_MAX
    return et


@dataclass(frozen=True)
class Found:
    et: int
    address: int
    column: int
    row: int
    anchor: Optional[tuple] = None     # (column, row) of the PID cells in 3x3 mode
    x: int = 0
    y: int = 0


# ----------------------------------------------------------------------------
# Refined position
# ----------------------------------------------------------------------------
def nearest(value: Fraction) -> int:
    """Nearest integer, halves away from zero."""
    magnitude = int(abs(value) + Fraction(1, 2))
    return magnitude if value >= 0 else -magnitude


def center_of_gravity(view: np.ndarray, column: int, row: int, cluster3: bool) -> tuple:
    """(X, Y) in eighths of a tower, all towers joined, exact.

    The footprint's middle is the center tower in 3x3 mode and the corner
    shared by the four towers in 2x2 mode.
    """
    if cluster3:
        columns, rows = range(column - 1, column + 2), range(row - 1, row + 2)
        middle = (Fraction(column), Fraction(row))
    else:
        columns, rows = range(column, column + 2), range(row, row + 2)
        middle = (Fraction(2 * column + 1, 2), Fraction(2 * row + 1, 2))
    weights = [(x, y, int(view[y, x])) for y in rows for x in columns
               if 0 <= x < view.shape[1] and 0 <= y < view.shape[0]]
    total = sum(weight for _, _, weight in weights)
    if not total:
        return 0, 0
    mean_x = Fraction(sum(x * weight for x, _, weight in weights), total)
    mean_y = Fraction(sum(y * weight for _, y, weight in weights), total)
    return nearest(8 * (mean_x - middle[0])), nearest(8 * (mean_y - middle[1]))


def offset_bits(x: int, y: int) -> int:
    return ((y & 0xF) << 4 | (x & 0xF)) << OFFSET_LSB


def block_maxima(et: np.ndarray) -> List[Found]:
    """Highest ET per 8 x 8 block, ties to the lower address {row, column}."""
    found = []
    for block in range(8):
        top, left = 8 * (block // 2), 8 * (block % 2)
        values = et[top:top + 8, left:left + 8].ravel()
        address = int(np.argmax(values))
        found.append(Found(int(values[address]), address, left + address % 8, top + address // 8))
    return found


# 3x3 neighbours before and after the center in address order, [row, column]
PRECEDING = np.array([[1, 1, 1], [1, 0, 0], [0, 0, 0]])
FOLLOWING = np.array([[0, 0, 0], [0, 0, 1], [1, 1, 1]])


def local_maxima(view: np.ndarray, fraction: int) -> List[Found]:
    """3x3 local maxima per 8 x 8 block, all towers joined, ties to the lower address.

    Only centers in columns 1 to 15 and rows 1 to 31 are candidates. The PID
    anchor is the highest of the four 2x2 clusters holding the center.
    """
    towers = view.astype(np.int64)
    raw = ndimage.correlate(towers, np.ones((3, 3), dtype=np.int64), mode="constant", cval=0)
    saturated = ndimage.maximum_filter(towers == ET_SATURATED, size=3, mode="constant", cval=0)
    before = ndimage.maximum_filter(towers, footprint=PRECEDING, mode="constant", cval=0)
    after = ndimage.maximum_filter(towers, footprint=FOLLOWING, mode="constant", cval=0)
    qualified = ((towers > before) & (towers >= after)
                 & ((64 * towers >= fraction * raw) | (towers == ET_SATURATED)))
    inside = np.zeros_like(qualified)
    inside[1:32, 1:16] = True
    qualified &= inside
    et = np.where(saturated, CLUSTER_ET_MAX, np.minimum(raw, CLUSTER_ET_MAX))
    quads = cluster_et(view)

    found = []
    for block in range(8):
        top, left = 8 * (block // 2), 8 * (block % 2)
        best = None
        for address in range(64):
            row, column = top + address // 8, left + address % 8
            if not qualified[row, column] or (best is not None and et[row, column] <= best.et):
                continue
            anchors = [(column - 1, row - 1), (column, row - 1), (column - 1, row), (column, row)]
            sums = [int(quads[r, c]) for c, r in anchors]
            x, y = center_of_gravity(view, column, row, True)
            best = Found(int(et[row, column]), address, column, row,
                         anchors[sums.index(max(sums))], x, y)
        found.append(best or Found(0, 0, left, top))
    return found


def maxima_word(et: int, address: int, flags: int, x: int = 0, y: int = 0) -> int:
    return et | address << 10 | flags << 16 | offset_bits(x, y)


@dataclass
class EcalResult:
    found: List[Found]
    flags: List[int]
    unerased: List[int]
    maxima: List[int]
    pion: Optional[tuple] = None       # (lead, partner) blocks of a tagged pair


FlagRule = Callable[[str, Found], int]


# ----------------------------------------------------------------------------
# Neutral-pion tag
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class PionWindow:
    """PI0_CTRL.MIN_ET and the mass window of a chip whose PI0_CTRL.ENABLE is set."""

    min_et: int = 0
    low: int = 0
    high: int = MASS_MAX


def pion_pair(found: List[Found], flags: List[int], window: PionWindow) -> Optional[tuple]:
    """(lead, partner, mass figure) of the two leading photons, None with fewer than two."""
    photons = [block for block, (item, flag) in enumerate(zip(found, flags))
               if flag == PHOTON_FLAG and item.et > window.min_et]
    if len(photons) < 2:
        return None
    lead, partner = sorted(photons, key=lambda block: (-found[block].et, block))[:2]
    first, second = found[lead], found[partner]
    distance = (first.column - second.column) ** 2 + (first.row - second.row) ** 2
    return lead, partner, first.et * second.et * distance


def pion_tag(found: List[Found], flags: List[int], window: PionWindow) -> Optional[tuple]:
    """(lead, partner) of the tagged pair, None when the pair is missing or outside the window."""
    pair = pion_pair(found, flags, window)
    if pair is None or not window.low <= pair[2] <= window.high:
        return None
    return pair[:2]


def tag_bits(partner: int) -> int:
    return 1 << LEAD_BIT | partner << PARTNER_LSB


def maxima_2x2(view: np.ndarray) -> List[Found]:
    found = block_maxima(cluster_et(view))
    return [replace(item, x=x, y=y) for item in found
            for x, y in [center_of_gravity(view, item.column, item.row, False)]]


Finder = Callable[[np.ndarray], List[Found]]


def ecal_results(views: Dict[str, np.ndarray], flag_rule: FlagRule,
                 erase: bool = False, finder: Optional[Dict[str, Finder]] = None,
                 pions: Optional[Dict[str, PionWindow]] = None) -> Dict[str, EcalResult]:
    """Unerased and maxima lane words of every ECAL chip, 2x2 unless ``finder`` names one.

    ``pions`` holds the window of every chip that tags neutral pions.
    """
    results = {}
    for chip in ECAL_CHIPS:
        found = (finder or {}).get(chip, maxima_2x2)(views[chip])
        flags = [flag_rule(chip, item) if item.et else 0 for item in found]
        unerased = [maxima_word(item.et, item.address, flag, item.x, item.y)
                    for item, flag in zip(found, flags)]
        # an erased maximum loses its offsets with its ET
        maxima = [maxima_word(0, item.address, 0) if erase and not flag
                  else maxima_word(item.et, item.address, flag, item.x, item.y)
                  for item, flag in zip(found, flags)]

        # the lead is a photon, so erase never clears its tag
        window = (pions or {}).get(chip)
        pion = None if window is None else pion_tag(found, flags, window)
        if pion is not None:
            lead, partner = pion
            unerased[lead] |= tag_bits(partner)
            maxima[lead] |= tag_bits(partner)
        results[chip] = EcalResult(found, flags, unerased, maxima, pion)
    return results


def hcal_maxima(scene: Scene, unerased: Optional[Dict[str, List[int]]] = None,
                route=None, match=None, finder: Optional[Finder] = None) -> List[int]:
    """HCAL block maxima, with the highest matching ECAL ET added.

    ``unerased`` holds the unerased maxima words of each ECAL chip, ``route``
    the ROUTE table as ``route[4B + Q][s]`` and ``match`` the match LUT rows
    of the bank as ``match[s][row]``.
    """
    found = (finder or maxima_2x2)(hcal_view(scene))
    words = []
    for block, item in enumerate(found):
        added = 0
        if item.et and unerased is not None and route is not None:
            quadrant = (item.address >> 5 & 1) << 1 | (item.address >> 2 & 1)
            for slot, index in enumerate(route[4 * block + quadrant]):
                if index is None:
                    continue
                chip = ECAL_CHIPS[index // 8]
                word = unerased[chip][index % 8]
                et, address = word & 0x3FF, word >> 10 & 0x3F
                row = item.address << 1 | address >> 5
                if et and match[slot][row] >> (address & 0x1F) & 1:
                    added = max(added, et)
        if added:
            words.append(maxima_word(min(item.et + added, CLUSTER_ET_MAX), item.address, 1,
                                     item.x, item.y))
        else:
            words.append(maxima_word(item.et, item.address, 0, item.x, item.y))
    return words


def constant_flags(flags: Dict[str, int]) -> FlagRule:
    """Every maximum of a chip gets the same flags, as from a constant LUT."""
    return lambda chip, item: flags[chip]


def preshower_flags(scene: Scene) -> FlagRule:
    """Photon when any of the four cells of the cluster has its preshower bit."""
    def rule(chip: str, item: Found) -> int:
        column, row = ORIGIN[chip]
        anchor = item.anchor or (item.column, item.row)
        column += anchor[0]
        row += anchor[1]
        cells = scene.preshower[row:row + 2, column + 1:column + 3]
        return PHOTON_FLAG if cells.any() else 0
    return rule


def global_anchor(chip: str, item: Found) -> tuple:
    column, row = ORIGIN[chip]
    return column + item.column, row + item.row


# ----------------------------------------------------------------------------
# Selector
# ----------------------------------------------------------------------------
def particle_type(lane: int, flags: int, source_kind: int) -> Optional[int]:
    if source_kind >> lane & 1:
        return HADRON
    if flags & ELECTRON_FLAG:
        return ELECTRON
    if flags & PHOTON_FLAG:
        return PHOTON
    return None


def pair_et(words: List[int], block: int) -> int:
    """ET of a lead plus that of the word its bits 29:27 name, saturated."""
    word = words[block]
    return min((word & 0x3FF) + (words[word >> PARTNER_LSB & 0x7] & 0x3FF), CLUSTER_ET_MAX)


def chosen(inputs: Dict[int, List[int]], source_kind: int, slots) -> List[List[tuple]]:
    """(ET, type, lane, block, address, bits 25:18) of the inputs each slot selects, in order.

    A lead of an ECAL lane is also a type-3 input, whose ET is its pair ET.
    """
    typed = []
    for lane, words in inputs.items():
        for block, word in enumerate(words):
            ptype = particle_type(lane, word >> 16 & 3, source_kind)
            if ptype is not None:
                typed.append((word & 0x3FF, ptype, lane, block, word >> 10 & 0x3F,
                              word >> OFFSET_LSB & 0xFF))
            if not source_kind >> lane & 1 and word >> LEAD_BIT & 1:
                typed.append((pair_et(words, block), PION, lane, block, word >> 10 & 0x3F,
                              word >> OFFSET_LSB & 0xFF))

    result = []
    for min_et, ptype, count in slots:
        eligible = sorted((item for item in typed if item[1] == ptype and item[0] > min_et),
                          key=lambda item: (-item[0], item[2], item[3], item[4]))
        result.append(eligible[:count])
    return result


def selection(inputs: Dict[int, List[int]], source_kind: int, slots, bx: int) -> List[List[int]]:
    """Four candidate words per type slot from the maxima of the source lanes."""
    result = []
    for items in chosen(inputs, source_kind, slots):
        words = [candidate_word(et, kind, lane, block, address, bx)
                 for et, kind, lane, block, address, _ in items]
        result.append(words + [0] * (4 - len(words)))
    return result


def offset_words(inputs: Dict[int, List[int]], source_kind: int, slots) -> List[int]:
    """Words 5 to 8 of the selector's maxima frame, one byte per candidate word of a slot."""
    words = []
    for items in chosen(inputs, source_kind, slots):
        words.append(sum(item[5] << (8 * place) for place, item in enumerate(items)))
    return words + [0]


def selector_inputs(ecal: Dict[str, EcalResult], hcal: List[int]) -> Dict[int, List[int]]:
    inputs = {SOURCE_LANE[chip]: ecal[chip].maxima for chip in ECAL_CHIPS}
    inputs[SOURCE_LANE["hcal"]] = hcal
    return inputs

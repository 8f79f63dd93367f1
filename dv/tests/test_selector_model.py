# ============================================================================
# test_selector_model.py : selector model against a threshold count
# ============================================================================
import numpy as np
import pytest

from model import selector
from model.selector import ELECTRON, HADRON, PHOTON, Slot
from tb.cases import seeds_of

BX = 0x5A3


def sources_from(rng, et_high=1024, flags_high=4, address_high=64):
    et = rng.integers(0, et_high, size=(16, 8))
    address = rng.integers(0, address_high, size=(16, 8))
    flags = rng.integers(0, flags_high, size=(16, 8))
    return [[int(et[lane, block] | address[lane, block] << 10 | flags[lane, block] << 16)
             for block in range(8)] for lane in range(16)]


def by_threshold(sources, source_kind, slot):
    """Selection by the highest threshold with COUNT inputs at or above it."""
    inputs = selector.entries(sources, source_kind)
    eligible = [entry for entry in inputs if entry.ptype == slot.ptype and entry.et > slot.min_et]
    if slot.count == 0:
        return []
    threshold = 0
    for value in range(1023, -1, -1):
        if sum(entry.et >= value for entry in eligible) >= slot.count:
            threshold = value
            break
    above = [entry for entry in eligible if entry.et > threshold]
    equal = [entry for entry in eligible if entry.et == threshold]
    chosen = above + equal[:slot.count - len(above)]

    # output order by repeated extraction of the first highest
    ordered = []
    while chosen:
        best = chosen[0]
        for entry in chosen[1:]:
            if entry.et > best.et or (entry.et == best.et and entry.order < best.order):
                best = entry
        ordered.append(best)
        chosen.remove(best)
    return ordered


@pytest.mark.parametrize("seed", seeds_of("test_selector_model", "random_against_threshold"))
def test_random_against_threshold(seed):
    rng = np.random.default_rng(seed)
    for _ in range(60):
        narrow = rng.random() < 0.5
        sources = sources_from(rng, et_high=int(rng.choice([4, 40, 1024])) if narrow else 1024)
        kind = int(rng.integers(0, 1 << 16))
        slots = [Slot(int(rng.integers(0, 40)), int(rng.integers(0, 3)), int(rng.integers(0, 5)))
                 for _ in range(3)]
        result = selector.select(sources, kind, slots, BX)
        for index, slot in enumerate(slots):
            assert result.selected[index] == by_threshold(sources, kind, slot)


def test_typing():
    words = [0x3 << 16 | 5, 0x2 << 16 | 5, 0x1 << 16 | 5, 5]
    assert [selector.particle_type(word, False) for word in words] == [ELECTRON, ELECTRON,
                                                                       PHOTON, None]
    assert all(selector.particle_type(word, True) == HADRON for word in words)


def test_word_layout_and_padding():
    sources = [[0] * 8 for _ in range(16)]
    sources[11][6] = 700 | 0x2D << 10 | 0x1 << 16
    sources[3][2] = 700 | 0x01 << 10 | 0x1 << 16
    result = selector.select(sources, 0, [Slot(0, PHOTON, 4), Slot(), Slot(0, HADRON, 4)], BX)
    first = 700 << 22 | PHOTON << 20 | 3 << 16 | 2 << 13 | 0x01 << 7 | (BX & 0x7F)
    second = 700 << 22 | PHOTON << 20 | 11 << 16 | 6 << 13 | 0x2D << 7 | (BX & 0x7F)
    assert result.cand_words == [first, second] + [0] * 6
    assert result.max_words == [0] * 8


def test_threshold_is_exclusive():
    sources = [[100 | 1 << 16] * 8 for _ in range(16)]
    assert selector.select(sources, 0, [Slot(100, PHOTON, 4)] * 3, BX).eligible == [0] * 3
    assert selector.select(sources, 0, [Slot(99, PHOTON, 4)] * 3, BX).eligible == [128] * 3


def test_slot_fields():
    slot = Slot(min_et=0x2A5, ptype=HADRON, count=3)
    assert slot.pack() == 0x2A5 | 2 << 16 | 3 << 20
    assert slot.field() == 0x2A5 | 2 << 10 | 3 << 12
    bus = selector.pack_slots([[Slot(), Slot(), Slot()], [Slot(), slot, Slot()]])
    assert bus >> (45 + 15) & 0x7FFF == slot.field()
    assert selector.pack_source_kind([0x0001, 0x8000]) == 0x1 | 0x8000 << 16
    assert selector.pack_source_kind([0xFFF5, 0x000A], 4) == 0x5 | 0xA << 4

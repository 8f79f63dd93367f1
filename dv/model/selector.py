# ============================================================================
# selector.py : top-n selector of the reference model
# ============================================================================
"""Selector mode: 128 source maxima in, three slots of candidates out.

The selection is a plain sort on (ET descending, address ascending), which
shares nothing with the bit-by-bit threshold search of the hardware. A
type-3 slot ranks the neutral-pion inputs by their pair ET, and its
candidates are given that ET and type 3.
"""

from dataclasses import dataclass, replace
from typing import List, Optional, Sequence, Tuple

from tb import fcov

from . import pi0
from .config import BankConfig

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
NUM_SOURCES     = 16
NUM_BLOCKS      = 8
NUM_SLOTS       = 3
SLOT_WORDS      = 4
COUNT_MAX       = 4

PHOTON, ELECTRON, HADRON, PION = 0, 1, 2, 3
FLAG_PHOTON     = 1 << 16
FLAG_ELECTRON   = 1 << 17
PION_LEAD       = 1 << pi0.LEAD_BIT
ET_MAX          = 1023

SLOT_FIELD_BITS = 15
BANK_SLOT_BITS  = NUM_SLOTS * SLOT_FIELD_BITS

POS_LSB         = 18
POS_MASK        = 0xFF
POS_PLACE_BITS  = 8


@dataclass(frozen=True)
class Slot:
    min_et: int = 0
    ptype: int = 0
    count: int = 0

    def pack(self) -> int:
        """SEL_SLOT register value."""
        return (self.min_et & 0x3FF) | (self.ptype & 0x3) << 16 | (self.count & 0x7) << 20

    def field(self) -> int:
        """{COUNT, type, MIN_ET} as carried inside the chip."""
        return (self.min_et & 0x3FF) | (self.ptype & 0x3) << 10 | (self.count & 0x7) << 12


@dataclass(frozen=True)
class Entry:
    et: int
    ptype: Optional[int]
    lane: int
    block: int
    address: int
    position: int = 0
    pion: bool = False
    partner_et: int = 0

    @property
    def order(self) -> int:
        """Position in the address order (lane, block, address)."""
        return self.lane << 9 | self.block << 6 | self.address

    @property
    def pair_et(self) -> int:
        return min(self.et + self.partner_et, ET_MAX)


@dataclass
class SelectorResult:
    cand_words: List[int]
    max_words: List[int]
    selected: List[List[Entry]]
    eligible: List[int]


# ----------------------------------------------------------------------------
# Typing
# ----------------------------------------------------------------------------
def particle_type(word: int, hcal: bool) -> Optional[int]:
    """Type of one maxima word, None when it has none."""
    if hcal:
        return HADRON
    if word & FLAG_ELECTRON:
        return ELECTRON
    if word & FLAG_PHOTON:
        return PHOTON
    return None


def entries(sources: Sequence[Sequence[int]], source_kind: int) -> List[Entry]:
    """The 128 inputs in address order."""
    found = []
    for lane in range(NUM_SOURCES):
        hcal = bool(source_kind >> lane & 1)
        words = [int(word) for word in sources[lane][:NUM_BLOCKS]]
        for block, word in enumerate(words):
            partner = words[word >> pi0.PARTNER_LSB & pi0.PARTNER_MASK]
            found.append(Entry(et=word & 0x3FF, ptype=particle_type(word, hcal), lane=lane,
                               block=block, address=word >> 10 & 0x3F,
                               position=word >> POS_LSB & POS_MASK,
                               pion=not hcal and bool(word & PION_LEAD),
                               partner_et=partner & 0x3FF))
    return found


# ----------------------------------------------------------------------------
# Selection
# ----------------------------------------------------------------------------
def candidate_word(entry: Entry, bx: int) -> int:
    return (entry.et << 22 | entry.ptype << 20 | entry.lane << 16 | entry.block << 13
            | entry.address << 7 | (bx & 0x7F))


def of_kind(entry: Entry, slot: Slot) -> bool:
    """Input of the slot's type, before the MIN_ET test."""
    return entry.pion if slot.ptype == PION else entry.ptype == slot.ptype


def slot_et(entry: Entry, slot: Slot) -> int:
    """ET by which the slot ranks the input."""
    return entry.pair_et if slot.ptype == PION else entry.et


def as_candidate(entry: Entry, slot: Slot) -> Entry:
    """The input as the slot reports it, with the pair ET and type 3 in a type-3 slot."""
    if slot.ptype != PION:
        return entry
    return replace(entry, et=entry.pair_et, ptype=PION, partner_et=0)


def select_slot(inputs: Sequence[Entry], slot: Slot) -> Tuple[List[Entry], int]:
    """Selected entries in output order and the number of eligible inputs."""
    eligible = [entry for entry in inputs
                if of_kind(entry, slot) and slot_et(entry, slot) > slot.min_et]
    if not 0 <= slot.count <= COUNT_MAX:
        raise ValueError(f"COUNT {slot.count} is refused by the register")
    ranked = sorted(eligible, key=lambda entry: (-slot_et(entry, slot), entry.order))
    if fcov.enabled():
        _cover(inputs, slot, ranked)
    return [as_candidate(entry, slot) for entry in ranked[:slot.count]], len(eligible)


def _cover(inputs: Sequence[Entry], slot: Slot, ranked: Sequence[Entry]) -> None:
    values = [slot_et(entry, slot) for entry in ranked]
    if len(ranked) >= max(slot.count, 1):
        fcov.hit(f"selector/count{slot.count}")
    if len(ranked) > slot.count:
        fcov.hit("selector/overflow")
        if slot.count and values[slot.count - 1] == values[slot.count]:
            fcov.hit("selector/tie_at_cut")
    if any(of_kind(entry, slot) and slot_et(entry, slot) == slot.min_et and slot_et(entry, slot)
           for entry in inputs):
        fcov.hit("selector/et_at_min")
    if slot.ptype != PION or not slot.count or not ranked:
        return

    # pair ET cases of a type-3 slot
    fcov.hit("pi0/slot_selected")
    chosen = ranked[:slot.count]
    if any(entry.et + entry.partner_et > ET_MAX for entry in chosen):
        fcov.hit("pi0/pair_et_saturated")
    if any(values.count(slot_et(entry, slot)) > 1 for entry in chosen):
        fcov.hit("pi0/pair_et_tie")


def _cover_slots(slots: Sequence[Slot], selected: Sequence[Sequence[Entry]]) -> None:
    picked = {kind: set() for kind in (PHOTON, PION)}
    for slot, chosen in zip(slots, selected):
        if slot.ptype in picked:
            picked[slot.ptype].update((entry.lane, entry.block) for entry in chosen)
    if picked[PHOTON] & picked[PION]:
        fcov.hit("pi0/beside_photon")


def slot_words(selected: Sequence[Entry], bx: int) -> List[int]:
    words = [candidate_word(entry, bx) for entry in selected]
    return words + [0] * (SLOT_WORDS - len(words))


def offset_word(selected: Sequence[Entry]) -> int:
    """Bits 25:18 of candidate word k of a slot in bits 8k-1 to 8k-8."""
    word = 0
    for place, entry in enumerate(selected):
        word |= entry.position << (POS_PLACE_BITS * place)
    if fcov.enabled() and any(entry.position for entry in selected):
        fcov.hit("position/selector_full" if len(selected) == SLOT_WORDS
                 else "position/selector_partial")
    return word


def select(sources: Sequence[Sequence[int]], source_kind: int, slots: Sequence[Slot],
           bx: int) -> SelectorResult:
    """Candidate and maxima lane payloads of one crossing.

    ``sources[l][k]`` is the maxima word of block ``k`` from source lane ``l``.
    """
    inputs = entries(sources, source_kind)
    selected, eligible = [], []
    for slot in slots:
        chosen, count = select_slot(inputs, slot)
        selected.append(chosen)
        eligible.append(count)
    if fcov.enabled():
        _cover_slots(slots, selected)
    cand_words = slot_words(selected[0], bx) + slot_words(selected[1], bx)
    max_words = slot_words(selected[2], bx) + [offset_word(chosen) for chosen in selected] + [0]
    return SelectorResult(cand_words=cand_words, max_words=max_words, selected=selected,
                          eligible=eligible)


def bank_slots(bank: BankConfig) -> List[Slot]:
    return [Slot(min_et=min_et, ptype=ptype, count=count)
            for min_et, ptype, count in bank.sel_slots]


def crossing_result(lanes: Sequence[Sequence[int]], bank: BankConfig, bx: int) -> SelectorResult:
    """Selector outcome for the released logical lanes of one crossing."""
    fcov.hit("mode/selector")
    return select(lanes[:NUM_SOURCES], bank.source_kind, bank_slots(bank), bx)


# ----------------------------------------------------------------------------
# Unit configuration buses
# ----------------------------------------------------------------------------
def pack_source_kind(kinds: Sequence[int], sources: int = NUM_SOURCES) -> int:
    """cfg_source_kind_i from the SOURCE_KIND of bank 0 and bank 1."""
    mask = (1 << sources) - 1
    return (kinds[0] & mask) | (kinds[1] & mask) << sources


def pack_slots(banks: Sequence[Sequence[Slot]]) -> int:
    """cfg_sel_slot_i from the three slots of bank 0 and bank 1."""
    value = 0
    for bank, slots in enumerate(banks):
        for index, slot in enumerate(slots):
            value |= slot.field() << (bank * BANK_SLOT_BITS + index * SLOT_FIELD_BITS)
    return value

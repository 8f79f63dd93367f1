# ============================================================================
# pion_reference.py : neutral-pion slots for the selector unit benches
# ============================================================================
"""Selector result with the slots of type 3 taken from the neutral-pion rule.

Slots of types 0 to 2 come from the reference model. A slot of type 3 is
computed here, from the maxima words alone, by a plain sort on the pair ET.
"""

from typing import List, Sequence, Tuple

from model import selector
from model.selector import Entry, SelectorResult, Slot

PION          = 3
ET_MASK       = 0x3FF
ET_MAX        = 1023
ADDRESS_LSB   = 10
ADDRESS_MASK  = 0x3F
POS_LSB       = 18
POS_MASK      = 0xFF
LEAD_BIT      = 26
PARTNER_LSB   = 27
PARTNER_MASK  = 0x7
NUM_BLOCKS    = 8
SLOT_WORDS    = 4


def pair_et(lane_words: Sequence[int], block: int) -> int:
    """ET of the word plus the ET of the word that its bits 29:27 name, saturated."""
    word = int(lane_words[block])
    partner = word >> PARTNER_LSB & PARTNER_MASK
    return min((word & ET_MASK) + (int(lane_words[partner]) & ET_MASK), ET_MAX)


def pion_inputs(sources: Sequence[Sequence[int]], source_kind: int) -> List[Entry]:
    """Every ECAL input with bit 26 set, in input order, with its pair ET."""
    found = []
    for lane, words in enumerate(sources):
        if source_kind >> lane & 1:
            continue
        for block in range(NUM_BLOCKS):
            word = int(words[block])
            if word >> LEAD_BIT & 1:
                found.append(Entry(et=pair_et(words, block), ptype=PION, lane=lane, block=block,
                                   address=word >> ADDRESS_LSB & ADDRESS_MASK,
                                   position=word >> POS_LSB & POS_MASK))
    return found


def pion_slot(inputs: Sequence[Entry], slot: Slot) -> Tuple[List[Entry], int]:
    """Selected inputs in output order and the number of eligible inputs."""
    eligible = [entry for entry in inputs if entry.et > slot.min_et]
    ranked = sorted(eligible, key=lambda entry: (-entry.et, entry.lane, entry.block))
    return ranked[:slot.count], len(eligible)


def candidate_words(chosen: Sequence[Entry], bx: int) -> List[int]:
    words = [entry.et << 22 | PION << 20 | entry.lane << 16 | entry.block << 13
             | entry.address << 7 | (bx & 0x7F) for entry in chosen]
    return words + [0] * (SLOT_WORDS - len(words))


def offset_word(chosen: Sequence[Entry]) -> int:
    return sum(entry.position << (8 * place) for place, entry in enumerate(chosen))


def select(sources: Sequence[Sequence[int]], source_kind: int, slots: Sequence[Slot],
           bx: int) -> SelectorResult:
    """Candidate and maxima lane payloads of one crossing."""
    result = selector.select(sources, source_kind, slots, bx)
    inputs = pion_inputs(sources, source_kind)
    for index, slot in enumerate(slots):
        if slot.ptype != PION:
            continue
        chosen, count = pion_slot(inputs, slot)
        words = candidate_words(chosen, bx)
        if index < 2:
            result.cand_words[SLOT_WORDS * index:SLOT_WORDS * (index + 1)] = words
        else:
            result.max_words[0:SLOT_WORDS] = words
        result.max_words[SLOT_WORDS + index] = offset_word(chosen)
        result.selected[index] = chosen
        result.eligible[index] = count
    return result

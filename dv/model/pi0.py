# ============================================================================
# pi0.py : neutral-pion tag of the reference model
# ============================================================================
"""Pairing of the two leading photons of one ECAL chip and crossing.

``words`` are the eight maxima words of one chip and crossing, block 0
first. Only the ET, address and flags (bits 17:0) are read, except by
``pair_et``, which follows the partner block of bits 29:27.
"""

from typing import List, Optional, Sequence, Tuple

from tb import fcov

from .config import BankConfig

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
ET_MASK         = 0x3FF
ET_MAX          = 1023
ADDRESS_LSB     = 10
ADDRESS_MASK    = 0x3F
FLAGS_LSB       = 16
FLAGS_MASK      = 0x3
FLAGS_PHOTON    = 0x1
FLAG_ELECTRON   = 0x2

LEAD_BIT        = 26
PARTNER_LSB     = 27
PARTNER_MASK    = 0x7
TAG_MASK        = 0xF << LEAD_BIT

MIN_ET_MASK     = 0x3FF
MASS_MASK       = 0x7FFFFFFF

BLOCK_DIM       = 8
COLUMN_LAST     = 15
ROW_LAST        = 31


# ----------------------------------------------------------------------------
# Fields
# ----------------------------------------------------------------------------
def et_of(word: int) -> int:
    return int(word) & ET_MASK


def flags_of(word: int) -> int:
    return (int(word) >> FLAGS_LSB) & FLAGS_MASK


def tower_of(words: Sequence[int], block: int) -> Tuple[int, int]:
    """(column, row) of the maximum of ``block``."""
    address = (int(words[block]) >> ADDRESS_LSB) & ADDRESS_MASK
    column = BLOCK_DIM * (block % 2) + (address & 0x7)
    row = BLOCK_DIM * (block // 2) + (address >> 3)
    return column, row


def tag_field(partner: int) -> int:
    """Bits 29:26 of the lead's word."""
    return 1 << LEAD_BIT | (partner & PARTNER_MASK) << PARTNER_LSB


# ----------------------------------------------------------------------------
# Pairing
# ----------------------------------------------------------------------------
def photons(words: Sequence[int], bank: BankConfig) -> List[int]:
    """Blocks whose maximum is photon only and above MIN_ET, in block order."""
    min_et = bank.pi0_min_et & MIN_ET_MASK
    return [block for block, word in enumerate(words)
            if flags_of(word) == FLAGS_PHOTON and et_of(word) > min_et]


def ranked_photons(words: Sequence[int], bank: BankConfig) -> List[int]:
    """Photons by descending ET, equal ETs in block order."""
    return sorted(photons(words, bank), key=lambda block: (-et_of(words[block]), block))


def mass(words: Sequence[int], lead: int, partner: int) -> int:
    lead_column, lead_row = tower_of(words, lead)
    partner_column, partner_row = tower_of(words, partner)
    columns = abs(lead_column - partner_column)
    rows = abs(lead_row - partner_row)
    return et_of(words[lead]) * et_of(words[partner]) * (columns * columns + rows * rows)


def pair(words: Sequence[int], bank: BankConfig) -> Optional[Tuple[int, int, int]]:
    """(lead, partner, M) of an enabled bank with two photons, whatever the window."""
    if not bank.pi0_enable & 1:
        return None
    ranked = ranked_photons(words, bank)
    if len(ranked) < 2:
        return None
    lead, partner = ranked[0], ranked[1]
    return lead, partner, mass(words, lead, partner)


def in_window(figure: int, bank: BankConfig) -> bool:
    return (bank.pi0_mass_lo & MASS_MASK) <= figure <= (bank.pi0_mass_hi & MASS_MASK)


def tag(words: Sequence[int], bank: BankConfig) -> Optional[Tuple[int, int]]:
    """(lead, partner) of a tagged pair, None when nothing is tagged."""
    found = pair(words, bank)
    if found is None or not in_window(found[2], bank):
        return None
    return found[0], found[1]


def tagged(words: Sequence[int], bank: BankConfig) -> List[int]:
    """The words with bits 29:26 replaced by the tag of the crossing."""
    result = [int(word) & ~TAG_MASK for word in words]
    found = tag(words, bank)
    if found is not None:
        lead, partner = found
        result[lead] |= tag_field(partner)
    return result


# ----------------------------------------------------------------------------
# Selector side
# ----------------------------------------------------------------------------
def pair_et(words: Sequence[int], block: int) -> int:
    """ET of ``block`` plus the ET of the block named by its bits 29:27, saturated.

    The partner word is read as received, so a word naming its own block
    adds its own ET.
    """
    partner = (int(words[block]) >> PARTNER_LSB) & PARTNER_MASK
    return min(et_of(words[block]) + et_of(words[partner]), ET_MAX)


# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
def cover(words: Sequence[int], bank: BankConfig) -> None:
    """Tag cases of one ECAL crossing, from its maxima words before the tag."""
    ranked = ranked_photons(words, bank)
    if not bank.pi0_enable & 1:
        if len(ranked) >= 2:
            fcov.hit("pi0/disabled")
        return

    min_et = bank.pi0_min_et & MIN_ET_MASK
    for word in words:
        if flags_of(word) & FLAG_ELECTRON and et_of(word) > min_et:
            fcov.hit("pi0/electron_excluded")
        if flags_of(word) == FLAGS_PHOTON and et_of(word) == min_et:
            fcov.hit("pi0/min_et_equal")

    if len(ranked) < 2:
        fcov.hit("pi0/few_photons")
        return
    if len(ranked) >= 3:
        fcov.hit("pi0/three_photons")
    ets = [et_of(words[block]) for block in ranked]
    if ets[0] == ets[1] or (len(ets) >= 3 and ets[1] == ets[2]):
        fcov.hit("pi0/et_tie")

    lead, partner, figure = pair(words, bank)
    lead_column, lead_row = tower_of(words, lead)
    partner_column, partner_row = tower_of(words, partner)
    if {lead_column, partner_column} == {0, COLUMN_LAST}:
        fcov.hit("pi0/columns_0_15")
    if {lead_row, partner_row} == {0, ROW_LAST}:
        fcov.hit("pi0/rows_0_31")

    low, high = bank.pi0_mass_lo & MASS_MASK, bank.pi0_mass_hi & MASS_MASK
    if figure < low:
        fcov.hit("pi0/below_lo")
    elif figure > high:
        fcov.hit("pi0/above_hi")
    else:
        fcov.hit("pi0/tag")
        if bank.cluster3:
            fcov.hit("pi0/tag_3x3")
        if figure == low:
            fcov.hit("pi0/at_lo")
        if figure == high:
            fcov.hit("pi0/at_hi")

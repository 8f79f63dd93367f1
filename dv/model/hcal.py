# ============================================================================
# hcal.py : HCAL combiner of the reference model
# ============================================================================
"""ECAL energy added to the HCAL block maxima of one crossing.

ECAL maxima are numbered ``8 * (lane - 18) + block`` over logical lanes 18
to 21. Routing and match LUT are taken from the crossing's bank.
"""

from dataclasses import dataclass, field
from typing import List, Optional, Sequence, Tuple

from .config import BankConfig

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
ECAL_LANE0    = 18
ECAL_LANES    = 4
BLOCKS        = 8
ECAL_MAXIMA   = ECAL_LANES * BLOCKS
SLOTS         = 4
QUADRANTS     = 4
LUT_ROWS      = 128
ET_MAX        = 1023
FLAG_ADDED    = 1
ROUTE_VALID   = 0x20
ROUTE_INDEX   = 0x1F
LUT_ID_SLOT0  = 1


@dataclass
class EcalMaximum:
    index: int
    et: int
    address: int


@dataclass
class ParityRead:
    """An HCAL LUT read whose parity failed."""

    block: int
    slot: int
    row: int


@dataclass
class Combination:
    """Outcome of one HCAL block maximum."""

    et: int
    flags: int
    matches: List[EcalMaximum] = field(default_factory=list)
    parity: List[ParityRead] = field(default_factory=list)


# ----------------------------------------------------------------------------
# Fields
# ----------------------------------------------------------------------------
def quadrant(address: int) -> int:
    """Quadrant ``{a[5], a[2]}`` of an address within a block."""
    return ((address >> 5) & 1) << 1 | ((address >> 2) & 1)


def lut_row(hcal_address: int, ecal_address: int) -> int:
    return (hcal_address & 0x3F) << 1 | ((ecal_address >> 5) & 1)


def ecal_maxima(released: Sequence[Sequence[int]]) -> List[EcalMaximum]:
    """The 32 ECAL maxima of logical lanes 18 to 21, flags and upper bits ignored."""
    maxima = []
    for index in range(ECAL_MAXIMA):
        word = int(released[ECAL_LANE0 + index // BLOCKS][index % BLOCKS])
        maxima.append(EcalMaximum(index=index, et=word & 0x3FF, address=(word >> 10) & 0x3F))
    return maxima


def route_entry(bank: BankConfig, block: int, address: int, slot: int) -> Optional[int]:
    return bank.route[QUADRANTS * block + quadrant(address)][slot]


def route_word(entries: Sequence[Optional[int]]) -> int:
    """ROUTE register value from four slot entries (None for an empty slot)."""
    word = 0
    for slot, entry in enumerate(entries):
        if entry is not None:
            word |= (ROUTE_VALID | (entry & ROUTE_INDEX)) << (8 * slot)
    return word


# ----------------------------------------------------------------------------
# Combination
# ----------------------------------------------------------------------------
def combine_block(block: int, et: int, address: int, ecal: Sequence[EcalMaximum],
                  bank: BankConfig) -> Combination:
    """One HCAL maximum with the highest matching ECAL ET added.

    No lookup is made for an HCAL maximum of ET 0 or an ECAL maximum of ET 0.
    """
    outcome = Combination(et=et, flags=0)
    if et == 0:
        return outcome
    for slot in range(SLOTS):
        entry = route_entry(bank, block, address, slot)
        if entry is None or ecal[entry].et == 0:
            continue
        candidate = ecal[entry]
        row = lut_row(address, candidate.address)

        # a failed parity check reads as no match
        if bank.hcal_parity_bad[slot][row]:
            outcome.parity.append(ParityRead(block=block, slot=slot, row=row))
            continue
        if (bank.hcal_lut[slot][row] >> (candidate.address & 0x1F)) & 1:
            outcome.matches.append(candidate)

    if outcome.matches:
        best = max(candidate.et for candidate in outcome.matches)
        outcome.et = min(et + best, ET_MAX)
        outcome.flags = FLAG_ADDED
    return outcome


def combine(maxima: Sequence[Tuple[int, int]], released: Sequence[Sequence[int]],
            bank: BankConfig) -> List[Combination]:
    """Every HCAL block maximum ``(ET, address)`` of a crossing, block 0 first."""
    ecal = ecal_maxima(released)
    return [combine_block(block, et, address, ecal, bank)
            for block, (et, address) in enumerate(maxima)]


def first_parity_error(outcomes: Sequence[Combination]) -> Optional[ParityRead]:
    """Error that PARITY_STATUS records: lowest block, then lowest slot."""
    for outcome in outcomes:
        if outcome.parity:
            return min(outcome.parity, key=lambda read: read.slot)
    return None


def parity_status(error: ParityRead, bank_index: int) -> int:
    """PARITY_STATUS value for an HCAL LUT error in the bank ``bank_index``."""
    return 1 | (LUT_ID_SLOT0 + error.slot) << 1 | (bank_index & 1) << 4 | error.row << 8


# ----------------------------------------------------------------------------
# LUT contents
# ----------------------------------------------------------------------------
def lut_address(base: int, slot: int, row: int, stride: int = 0x200) -> int:
    return base + stride * slot + 4 * row

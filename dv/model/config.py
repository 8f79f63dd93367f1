# ============================================================================
# config.py : banked and setup configuration seen by the model
# ============================================================================
"""Configuration records shared by the reference model and the tests.

Field names follow the register map of the interface specification.
"""

from dataclasses import dataclass, field
from typing import List

NUM_LANES = 24
ROWS = 32
COLS = 16


def _identity_remap() -> List[int]:
    return list(range(NUM_LANES))


def _all_joined() -> List[List[int]]:
    return [[1] * COLS for _ in range(ROWS)]


@dataclass
class BankConfig:
    """One bank of the banked configuration."""

    chip_mode: int = 0            # 0 ECAL, 1 HCAL, 2 selector
    cluster3: int = 0
    erase: int = 0
    polarity: int = 0
    failover_en: int = 0
    fraction: int = 0
    lane_enable: int = 0          # bit l = logical lane l
    spare_lane: int = 23
    spare_en: int = 0
    out_lane_id: List[int] = field(default_factory=lambda: [0, 0, 0, 0])
    source_kind: int = 0
    sel_slots: List[tuple] = field(default_factory=lambda: [(0, 0, 0)] * 3)  # (min_et, type, count)
    pi0_enable: int = 0
    pi0_min_et: int = 0
    pi0_mass_lo: int = 0
    pi0_mass_hi: int = 0
    remap: List[int] = field(default_factory=_identity_remap)
    join_right: List[List[int]] = field(default_factory=_all_joined)  # [row][col]
    join_up: List[List[int]] = field(default_factory=_all_joined)     # [row][col]
    pid_lut: List[int] = field(default_factory=lambda: [0] * 256)     # bit 0 photon, bit 1 electron
    pid_parity_bad: List[bool] = field(default_factory=lambda: [False] * 256)
    # HCAL combiner: route[4B + Q][s] is an ECAL maximum index 0 to 31 or None,
    # hcal_lut[s][row] the 32 match bits of row {HCAL address, ECAL address[5]}
    route: List[List] = field(default_factory=lambda: [[None] * 4 for _ in range(32)])
    hcal_lut: List[List[int]] = field(default_factory=lambda: [[0] * 128 for _ in range(4)])
    hcal_parity_bad: List[List[bool]] = field(
        default_factory=lambda: [[False] * 128 for _ in range(4)])


@dataclass
class SetupConfig:
    """Setup registers, not banked."""

    orbit_len: int = 3564
    bcr_offset: int = 0
    h_left: int = 1
    h_down: int = 2
    align: int = 4
    release_phase: int = 0
    lane_latency: List[int] = field(default_factory=lambda: [0] * NUM_LANES)  # cycles

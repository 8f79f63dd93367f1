# ============================================================================
# frames.py : lane frame layer of the reference model
# ============================================================================
"""Lane frames: CRC-16, header fields, payload layouts, build and parse.

Words are plain Python ints of 32 bits. A frame is a header word, eight
payload words and a CRC word.
"""

from __future__ import annotations

from dataclasses import dataclass, field, replace
from enum import IntEnum

# ----------------------------------------------------------------------------
# Frame constants
# ----------------------------------------------------------------------------
MARKER         = 0x59
FRAME_WORDS    = 10
PAYLOAD_WORDS  = 8
WORD_MASK      = 0xFFFF_FFFF
NUM_LANES      = 24
NUM_OUT_LANES  = 4
PHASES         = 10

CRC_POLY       = 0x1021
CRC_INIT       = 0xFFFF

TOWER_COLS     = 16
TOWER_ROWS     = 32
ET_SATURATED   = 255
CLUSTER_ET_MAX = 1023
NUM_BLOCKS     = 8
BLOCK_DIM      = 8
MAX_X_LSB      = 18
MAX_Y_LSB      = 22
MAX_PAD_LSB    = 26
OFFSET_MIN     = -8
OFFSET_MAX     = 7

PS_COLS        = 19
PS_ROWS        = 33
PS_LANES       = 5


class FrameType(IntEnum):
    IDLE     = 0
    TOWER    = 1
    HALO_ROW = 2
    HALO_COL = 3
    PRESHOWER = 4
    MAXIMA   = 5
    CANDIDATES = 6
    UNERASED = 7


class Mode(IntEnum):
    ECAL     = 0
    HCAL     = 1
    SELECTOR = 2


class OutLane(IntEnum):
    MAXIMA     = 0
    HALO_DOWN  = 1
    HALO_LEFT  = 2
    CANDIDATES = 3


class Particle(IntEnum):
    PHOTON   = 0
    ELECTRON = 1
    HADRON   = 2


# ----------------------------------------------------------------------------
# CRC-16
# ----------------------------------------------------------------------------
def crc16_update(crc: int, value: int, width: int) -> int:
    """Shift ``width`` bits of ``value`` into ``crc``, most significant first."""
    for bit in range(width - 1, -1, -1):
        feedback = ((crc >> 15) ^ (value >> bit)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc16_words_bitwise(words, init: int = CRC_INIT) -> int:
    """CRC of a sequence of 32-bit words, each shifted in from bit 31."""
    crc = init
    for word in words:
        crc = crc16_update(crc, word & WORD_MASK, 32)
    return crc


# byte table built from the bitwise reference, for simulation speed
_CRC_TABLE = [crc16_update(byte << 8, 0, 8) for byte in range(256)]


def crc16_words(words, init: int = CRC_INIT) -> int:
    """Same result as crc16_words_bitwise, a byte at a time."""
    crc = init
    table = _CRC_TABLE
    for word in words:
        for shift in (24, 16, 8, 0):
            crc = ((crc << 8) & 0xFFFF) ^ table[((crc >> 8) ^ (word >> shift)) & 0xFF]
    return crc


def crc16_bytes(data: bytes, init: int = CRC_INIT) -> int:
    """CRC of a byte string with the same polynomial and bit order."""
    crc = init
    for byte in data:
        crc = crc16_update(crc, byte, 8)
    return crc


# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Header:
    """Header word fields."""

    bx: int
    lane_id: int
    ftype: int
    degraded: int = 0
    epoch: int = 0
    marker: int = MARKER

    def pack(self) -> int:
        return ((self.marker & 0x7F) << 25
                | (self.bx & 0xFFF) << 13
                | (self.lane_id & 0x1F) << 8
                | (self.ftype & 0x7) << 5
                | (self.degraded & 0x1) << 4
                | (self.epoch & 0xF))

    @classmethod
    def unpack(cls, word: int) -> "Header":
        return cls(bx=(word >> 13) & 0xFFF,
                   lane_id=(word >> 8) & 0x1F,
                   ftype=(word >> 5) & 0x7,
                   degraded=(word >> 4) & 0x1,
                   epoch=word & 0xF,
                   marker=(word >> 25) & 0x7F)


def is_marker(word: int) -> bool:
    """True when bits 31:25 hold the sync marker."""
    return (word >> 25) & 0x7F == MARKER


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
@dataclass
class Frame:
    """One lane frame: header fields and eight payload words."""

    bx: int
    lane_id: int
    ftype: int
    degraded: int = 0
    epoch: int = 0
    payload: list = field(default_factory=lambda: [0] * PAYLOAD_WORDS)
    marker: int = MARKER

    def __post_init__(self):
        self.payload = [int(word) & WORD_MASK for word in self.payload]
        if len(self.payload) != PAYLOAD_WORDS:
            raise ValueError(f"payload has {len(self.payload)} words, not {PAYLOAD_WORDS}")

    @property
    def header(self) -> Header:
        return Header(self.bx, self.lane_id, self.ftype, self.degraded, self.epoch, self.marker)

    def header_word(self) -> int:
        return self.header.pack()

    def crc(self) -> int:
        return crc16_words([self.header_word(), *self.payload])

    def words(self) -> list:
        """The ten words as sent, CRC word last."""
        return [self.header_word(), *self.payload, self.crc()]

    def copy(self, **changes) -> "Frame":
        return replace(self, payload=list(self.payload), **changes)


@dataclass
class ParsedFrame:
    """A frame read back from ten words, with its checks."""

    frame: Frame
    crc_word: int
    crc_ok: bool
    marker_ok: bool
    errors: list

    @property
    def ok(self) -> bool:
        return self.crc_ok and self.marker_ok


def parse_frame(words) -> ParsedFrame:
    """Split ten words into a Frame and check marker, CRC and CRC padding."""
    words = [int(word) & WORD_MASK for word in words]
    if len(words) != FRAME_WORDS:
        raise ValueError(f"frame has {len(words)} words, not {FRAME_WORDS}")

    header = Header.unpack(words[0])
    frame = Frame(header.bx, header.lane_id, header.ftype, header.degraded, header.epoch,
                  words[1:9], header.marker)
    crc_word = words[9]
    errors = []

    marker_ok = header.marker == MARKER
    if not marker_ok:
        errors.append(f"marker 0x{header.marker:02x}")
    crc_ok = crc_word == crc16_words(words[:9])
    if not crc_ok:
        errors.append(f"CRC word 0x{crc_word:08x}, expected 0x{crc16_words(words[:9]):04x}")
    return ParsedFrame(frame, crc_word, crc_ok, marker_ok, errors)


# ----------------------------------------------------------------------------
# Logical lanes and output lanes by mode
# ----------------------------------------------------------------------------
_INPUT_TYPES = {
    Mode.ECAL: {**{lane: FrameType.TOWER for lane in range(16)},
                16: FrameType.HALO_ROW,
                17: FrameType.HALO_COL,
                **{lane: FrameType.PRESHOWER for lane in range(18, 23)}},
    Mode.HCAL: {**{lane: FrameType.TOWER for lane in range(16)},
                16: FrameType.HALO_ROW,
                17: FrameType.HALO_COL,
                **{lane: FrameType.UNERASED for lane in range(18, 22)}},
    Mode.SELECTOR: {lane: FrameType.MAXIMA for lane in range(16)},
}

_OUTPUT_TYPES = {
    Mode.ECAL: (FrameType.MAXIMA, FrameType.HALO_ROW, FrameType.HALO_COL, FrameType.UNERASED),
    Mode.HCAL: (FrameType.MAXIMA, FrameType.HALO_ROW, FrameType.HALO_COL, FrameType.IDLE),
    Mode.SELECTOR: (FrameType.CANDIDATES, FrameType.IDLE, FrameType.IDLE, FrameType.CANDIDATES),
}


def input_type(mode: int, logical_lane: int):
    """Frame type that logical lane expects in a chip mode, or None when unused."""
    return _INPUT_TYPES[Mode(mode)].get(logical_lane)


def used_lanes(mode: int) -> list:
    """Logical lanes used in a chip mode."""
    return sorted(_INPUT_TYPES[Mode(mode)])


def output_type(mode: int, out_lane: int) -> FrameType:
    """Frame type sent on an output lane in a chip mode."""
    return _OUTPUT_TYPES[Mode(mode)][out_lane]


# ----------------------------------------------------------------------------
# Tower column and halo column
# ----------------------------------------------------------------------------
def _pack_bytes(values) -> list:
    values = [int(value) for value in values]
    if any(value < 0 or value > 0xFF for value in values):
        raise ValueError("ET values must be 0 to 255")
    words = []
    for start in range(0, len(values), 4):
        word = 0
        for index, value in enumerate(values[start:start + 4]):
            word |= value << (8 * index)
        words.append(word)
    return words


def _unpack_bytes(words, count: int) -> list:
    values = []
    for word in words:
        values.extend((word >> (8 * index)) & 0xFF for index in range(4))
    return values[:count]


def tower_payload(column) -> list:
    """Payload of a tower or halo column frame from 32 ETs, row 0 first."""
    if len(column) != TOWER_ROWS:
        raise ValueError(f"column has {len(column)} rows, not {TOWER_ROWS}")
    return _pack_bytes(column)


def tower_column(payload) -> list:
    """32 ETs, row 0 first, from a tower or halo column payload."""
    return _unpack_bytes(payload, TOWER_ROWS)


# ----------------------------------------------------------------------------
# Halo row
# ----------------------------------------------------------------------------
def halo_row_payload(row, corner: int) -> list:
    """Payload of a halo row frame from 16 ETs, column 0 first, and the corner."""
    if len(row) != TOWER_COLS:
        raise ValueError(f"row has {len(row)} columns, not {TOWER_COLS}")
    return _pack_bytes(row) + _pack_bytes([corner]) + [0, 0, 0]


def halo_row(payload) -> tuple:
    """(16 ETs, corner) from a halo row payload. Unused bits are ignored."""
    return _unpack_bytes(payload[:4], TOWER_COLS), payload[4] & 0xFF


# ----------------------------------------------------------------------------
# Preshower and bi-pad
# ----------------------------------------------------------------------------
def ps_index(column: int, row: int) -> int:
    """Cell index n of (column, row), column -1 to 17 and row 0 to 32."""
    if not (-1 <= column <= 17 and 0 <= row <= 32):
        raise ValueError(f"cell ({column}, {row}) is outside the preshower image")
    return PS_COLS * row + column + 1


def ps_payloads(preshower, bipad) -> list:
    """Five payloads, logical lane 18 first, from two [33][19] bit images.

    The images are indexed [row][column + 1], so column -1 is index 0.
    """
    vector = 0
    for row in range(PS_ROWS):
        for column in range(-1, PS_COLS - 1):
            n = ps_index(column, row)
            vector |= (int(preshower[row][column + 1]) & 1) << (2 * n)
            vector |= (int(bipad[row][column + 1]) & 1) << (2 * n + 1)

    words = [(vector >> (32 * index)) & WORD_MASK for index in range(PS_LANES * PAYLOAD_WORDS)]
    return [words[PAYLOAD_WORDS * lane:PAYLOAD_WORDS * (lane + 1)] for lane in range(PS_LANES)]


def ps_images(payloads) -> tuple:
    """(preshower, bipad) [33][19] bit images from the five payloads."""
    vector = 0
    for index, word in enumerate(word for payload in payloads for word in payload):
        vector |= (word & WORD_MASK) << (32 * index)

    preshower = [[0] * PS_COLS for _ in range(PS_ROWS)]
    bipad = [[0] * PS_COLS for _ in range(PS_ROWS)]
    for row in range(PS_ROWS):
        for column in range(-1, PS_COLS - 1):
            n = ps_index(column, row)
            preshower[row][column + 1] = (vector >> (2 * n)) & 1
            bipad[row][column + 1] = (vector >> (2 * n + 1)) & 1
    return preshower, bipad


# ----------------------------------------------------------------------------
# Block maxima
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Maximum:
    """One block maximum: ET, address {row[2:0], column[2:0]}, flags and offsets."""

    et: int = 0
    address: int = 0
    flags: int = 0
    x: int = 0
    y: int = 0

    def pack(self) -> int:
        if not (0 <= self.et <= CLUSTER_ET_MAX and 0 <= self.address < 64 and 0 <= self.flags < 4
                and OFFSET_MIN <= self.x <= OFFSET_MAX and OFFSET_MIN <= self.y <= OFFSET_MAX):
            raise ValueError(f"maximum out of range: {self}")
        return (self.et | self.address << 10 | self.flags << 16
                | (self.x & 0xF) << MAX_X_LSB | (self.y & 0xF) << MAX_Y_LSB)

    @classmethod
    def unpack(cls, word: int) -> "Maximum":
        return cls(word & 0x3FF, (word >> 10) & 0x3F, (word >> 16) & 0x3,
                   _signed4(word >> MAX_X_LSB), _signed4(word >> MAX_Y_LSB))


def _signed4(value: int) -> int:
    value &= 0xF
    return value - 16 if value & 0x8 else value


def block_of(column: int, row: int) -> tuple:
    """(block, address) of tower (column, row) of the chip."""
    block = 2 * (row // BLOCK_DIM) + column // BLOCK_DIM
    address = (row % BLOCK_DIM) << 3 | column % BLOCK_DIM
    return block, address


def tower_of(block: int, address: int) -> tuple:
    """(column, row) of an address in a block."""
    column = BLOCK_DIM * (block % 2) + (address & 0x7)
    row = BLOCK_DIM * (block // 2) + (address >> 3)
    return column, row


def maxima_payload(maxima) -> list:
    """Payload of a maxima or unerased maxima frame, block 0 in word 1."""
    if len(maxima) != NUM_BLOCKS:
        raise ValueError(f"{len(maxima)} maxima, not {NUM_BLOCKS}")
    return [maximum.pack() for maximum in maxima]


def maxima(payload) -> list:
    """Eight Maximum records from a maxima payload."""
    return [Maximum.unpack(word) for word in payload]


def maxima_padding_ok(payload) -> bool:
    """True when bits 31:26 of every maxima word are zero."""
    return all(word >> MAX_PAD_LSB == 0 for word in payload)


# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Candidate:
    """One selector candidate."""

    et: int
    ptype: int
    lane: int
    block: int
    address: int
    bx_low: int

    def pack(self) -> int:
        return ((self.et & 0x3FF) << 22
                | (self.ptype & 0x3) << 20
                | (self.lane & 0xF) << 16
                | (self.block & 0x7) << 13
                | (self.address & 0x3F) << 7
                | (self.bx_low & 0x7F))

    @classmethod
    def unpack(cls, word: int) -> "Candidate":
        return cls(et=(word >> 22) & 0x3FF,
                   ptype=(word >> 20) & 0x3,
                   lane=(word >> 16) & 0xF,
                   block=(word >> 13) & 0x7,
                   address=(word >> 7) & 0x3F,
                   bx_low=word & 0x7F)


def candidate_word(et: int, ptype: int, lane: int, block: int, address: int, bx: int) -> int:
    """Candidate word with the low seven bits of the BX ID."""
    return Candidate(et, ptype, lane, block, address, bx & 0x7F).pack()

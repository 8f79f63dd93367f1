# ============================================================================
# test_frames_model.py : frame layer of the reference model
# ============================================================================

import binascii

import numpy as np
import pytest

from model import frames
from model.frames import Candidate, Frame, FrameType, Header, Maximum, Mode
from tb.cases import seed_of

RNG_SEED = seed_of("test_frames_model", "words")


# ----------------------------------------------------------------------------
# CRC
# ----------------------------------------------------------------------------
def test_crc_of_zero_word():
    assert frames.crc16_words_bitwise([0x00000000]) == 0x84C0
    assert frames.crc16_words([0x00000000]) == 0x84C0


def test_crc_standard_check_value():
    # CRC-16/CCITT-FALSE check value
    assert frames.crc16_bytes(b"123456789") == 0x29B1


def test_crc_matches_library_implementation():
    rng = np.random.default_rng(RNG_SEED)
    for _ in range(200):
        words = [int(word) for word in rng.integers(0, 1 << 32, size=9, dtype=np.uint64)]
        data = b"".join(word.to_bytes(4, "big") for word in words)
        assert frames.crc16_words_bitwise(words) == binascii.crc_hqx(data, 0xFFFF)
        assert frames.crc16_words(words) == frames.crc16_words_bitwise(words)


def test_crc_catches_every_single_bit_error():
    frame = Frame(bx=1234, lane_id=5, ftype=FrameType.TOWER, payload=list(range(8)))
    words = frame.words()
    for index in range(9):
        for bit in range(32):
            corrupted = list(words)
            corrupted[index] ^= 1 << bit
            assert not frames.parse_frame(corrupted).crc_ok


# ----------------------------------------------------------------------------
# Header and frame
# ----------------------------------------------------------------------------
def test_header_bit_positions():
    header = Header(bx=0xABC, lane_id=0x15, ftype=6, degraded=1, epoch=9)
    assert header.pack() == 0xB35795D9
    assert Header.unpack(0xB35795D9) == header


def test_header_fields_do_not_overlap():
    assert Header(bx=0xFFF, lane_id=0, ftype=0).pack() == 0xB3FFE000
    assert Header(bx=0, lane_id=0x1F, ftype=0).pack() == 0xB2001F00
    assert Header(bx=0, lane_id=0, ftype=7).pack() == 0xB20000E0
    assert Header(bx=0, lane_id=0, ftype=0, degraded=1).pack() == 0xB2000010
    assert Header(bx=0, lane_id=0, ftype=0, epoch=0xF).pack() == 0xB200000F


def test_frame_round_trip():
    rng = np.random.default_rng(RNG_SEED + 1)
    for _ in range(50):
        payload = [int(word) for word in rng.integers(0, 1 << 32, size=8, dtype=np.uint64)]
        frame = Frame(bx=int(rng.integers(0, 4096)), lane_id=int(rng.integers(0, 24)),
                      ftype=int(rng.integers(0, 8)), degraded=int(rng.integers(0, 2)),
                      epoch=int(rng.integers(0, 16)), payload=payload)
        words = frame.words()
        assert len(words) == 10
        assert words[9] >> 16 == 0
        parsed = frames.parse_frame(words)
        assert parsed.ok and not parsed.errors
        assert parsed.frame == frame


def test_parse_flags_marker_and_crc_padding():
    words = Frame(bx=7, lane_id=1, ftype=FrameType.TOWER).words()

    bad_marker = list(words)
    bad_marker[0] &= ~(1 << 25)
    bad_marker[9] = frames.crc16_words(bad_marker[:9])
    parsed = frames.parse_frame(bad_marker)
    assert parsed.crc_ok and not parsed.marker_ok and not parsed.ok

    padded = list(words)
    padded[9] |= 1 << 16
    assert not frames.parse_frame(padded).crc_ok


# ----------------------------------------------------------------------------
# Payload layouts
# ----------------------------------------------------------------------------
def test_tower_layout():
    column = list(range(1, 33))
    payload = frames.tower_payload(column)
    assert payload[0] == 0x04030201
    assert payload[7] == 0x201F1E1D
    assert frames.tower_column(payload) == column


def test_halo_row_layout():
    row = [0x10 + column for column in range(16)]
    payload = frames.halo_row_payload(row, corner=0xAB)
    assert payload[0] == 0x13121110
    assert payload[3] == 0x1F1E1D1C
    assert payload[4] == 0x000000AB
    assert payload[5:] == [0, 0, 0]
    assert frames.halo_row(payload) == (row, 0xAB)


def test_preshower_layout():
    assert frames.ps_index(-1, 0) == 0
    assert frames.ps_index(0, 0) == 1
    assert frames.ps_index(-1, 1) == 19
    assert frames.ps_index(17, 32) == 626
    with pytest.raises(ValueError):
        frames.ps_index(18, 0)

    empty = [[0] * 19 for _ in range(33)]

    # preshower of (-1, 0) is vector bit 0, word 1 of lane 18
    preshower = [list(row) for row in empty]
    preshower[0][0] = 1
    payloads = frames.ps_payloads(preshower, empty)
    assert payloads[0][0] == 0x1
    assert sum(word for payload in payloads for word in payload) == 1

    # bi-pad of (17, 32) is vector bit 1253, bit 5 of word 8 of lane 22
    bipad = [list(row) for row in empty]
    bipad[32][18] = 1
    payloads = frames.ps_payloads(empty, bipad)
    assert payloads[4][7] == 1 << (1253 - 39 * 32)

    rng = np.random.default_rng(RNG_SEED + 2)
    preshower = rng.integers(0, 2, size=(33, 19)).tolist()
    bipad = rng.integers(0, 2, size=(33, 19)).tolist()
    payloads = frames.ps_payloads(preshower, bipad)
    assert len(payloads) == 5 and all(len(payload) == 8 for payload in payloads)
    assert payloads[4][7] >> (1254 - 39 * 32) == 0
    assert frames.ps_images(payloads) == (preshower, bipad)


def test_block_addressing():
    assert frames.block_of(0, 0) == (0, 0)
    assert frames.block_of(9, 3) == (1, 25)
    assert frames.block_of(2, 12) == (2, 34)
    assert frames.block_of(15, 31) == (7, 63)
    for column in range(16):
        for row in range(32):
            assert frames.tower_of(*frames.block_of(column, row)) == (column, row)


def test_maxima_layout():
    word = Maximum(et=1023, address=0b101011, flags=2).pack()
    assert word == 0x2AFFF
    assert Maximum.unpack(word) == Maximum(1023, 43, 2)
    payload = frames.maxima_payload([Maximum(et=block) for block in range(8)])
    assert payload == list(range(8))
    assert frames.maxima_padding_ok(payload)
    assert frames.maxima_padding_ok([0xFF << 18] + [0] * 7)
    assert not frames.maxima_padding_ok([1 << 26] + [0] * 7)
    with pytest.raises(ValueError):
        Maximum(et=1024).pack()

    # offsets in bits 21:18 and 25:22, two's complement
    word = Maximum(et=240, address=0b001101, flags=1, x=3, y=-2).pack()
    assert word == 240 | 0b001101 << 10 | 1 << 16 | 0x3 << 18 | 0xE << 22
    assert Maximum.unpack(word) == Maximum(240, 13, 1, 3, -2)
    assert Maximum.unpack(0x8 << 18 | 0x7 << 22) == Maximum(x=-8, y=7)
    with pytest.raises(ValueError):
        Maximum(x=8).pack()


def test_candidate_layout():
    word = frames.candidate_word(et=0x3FF, ptype=2, lane=0xF, block=5, address=0x2A, bx=0x1FF)
    assert word == 0xFFEFB57F
    assert Candidate.unpack(word) == Candidate(0x3FF, 2, 0xF, 5, 0x2A, 0x7F)
    assert frames.candidate_word(0, 0, 0, 0, 1, 0) == 0x80


# ----------------------------------------------------------------------------
# Lane assignment
# ----------------------------------------------------------------------------
def test_lane_types_by_mode():
    assert frames.input_type(Mode.ECAL, 0) == FrameType.TOWER
    assert frames.input_type(Mode.ECAL, 16) == FrameType.HALO_ROW
    assert frames.input_type(Mode.ECAL, 17) == FrameType.HALO_COL
    assert frames.input_type(Mode.ECAL, 22) == FrameType.PRESHOWER
    assert frames.input_type(Mode.ECAL, 23) is None
    assert frames.input_type(Mode.HCAL, 21) == FrameType.UNERASED
    assert frames.input_type(Mode.HCAL, 22) is None
    assert frames.input_type(Mode.SELECTOR, 15) == FrameType.MAXIMA
    assert frames.input_type(Mode.SELECTOR, 16) is None
    assert frames.used_lanes(Mode.ECAL) == list(range(23))
    assert frames.used_lanes(Mode.HCAL) == list(range(22))
    assert frames.used_lanes(Mode.SELECTOR) == list(range(16))
